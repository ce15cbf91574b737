// Formal harness for the kept TRAIN and the ACK notice of cd_trn

`include "cd_fv_defs.svh"

module cd_trn_fv (
    input logic        lclk,
    input logic        lrst_n,
    input logic [17:0] lan_trn_align_ok,
    input logic [89:0] lan_trn_align_id,
    input logic [17:0] lan_trn_ltest_ok,
    input logic        lan_trn_ltest_done,
    input logic        lan_trn_deskew_ok,
    input logic        lan_trn_sync_ok,
    input logic        sbd_trn_valid,
    input logic [53:0] sbd_trn_msg,
    input logic        sbd_trn_ready,
    input logic        pwr_trn_lanes_up,
    input logic        pwr_trn_sleep,
    input logic        pwr_trn_wake,
    input logic        pwr_trn_hold,
    input logic        rtx_trn_retrain,
    input logic        upk_trn_fatal_err,
    input logic [ 1:0] pwr_trn_width,
    input logic        pck_trn_wlm_ready,
    input logic        upk_trn_wlm_valid,
    input logic [ 1:0] upk_trn_wlm_width,
    input logic [ 7:0] upk_trn_wlm_epoch,
    input logic        rtx_trn_wlm_done,
    input logic [ 1:0] cfg_width,
    input logic        cfg_spare_en,
    input logic        cfg_auto_train,
    input logic        cfg_train,
    input logic        cfg_retrain,
    input logic        cfg_disable,
    input logic        reg_trn_fec_en
);

  `include "cd_msg_defs.vh"
  `include "cd_reg_defs.vh"

  logic link_up;
  logic [2:0] lstate;

  cd_trn u_dut (
      .lclk                (lclk),
      .lrst_n              (lrst_n),
      .trn_lan_tx_mode     (),
      .trn_lan_rx_mode     (),
      .trn_lan_tx_map      (),
      .trn_lan_rx_map      (),
      .trn_lan_tx_width    (),
      .trn_lan_tx_run_width(),
      .trn_lan_rx_width    (),
      .lan_trn_align_ok    (lan_trn_align_ok),
      .lan_trn_align_id    (lan_trn_align_id),
      .lan_trn_ltest_ok    (lan_trn_ltest_ok),
      .lan_trn_ltest_done  (lan_trn_ltest_done),
      .lan_trn_deskew_ok   (lan_trn_deskew_ok),
      .lan_trn_sync_ok     (lan_trn_sync_ok),
      .sbd_trn_valid       (sbd_trn_valid),
      .sbd_trn_msg         (sbd_trn_msg),
      .trn_sbd_ready       (),
      .trn_sbd_valid       (),
      .trn_sbd_msg         (),
      .sbd_trn_ready       (sbd_trn_ready),
      .trn_pwr_lane_en     (),
      .pwr_trn_lanes_up    (pwr_trn_lanes_up),
      .pwr_trn_sleep       (pwr_trn_sleep),
      .pwr_trn_wake        (pwr_trn_wake),
      .pwr_trn_hold        (pwr_trn_hold),
      .trn_link_up         (link_up),
      .trn_link_init       (),
      .trn_link_lost       (),
      .rtx_trn_retrain     (rtx_trn_retrain),
      .upk_trn_fatal_err   (upk_trn_fatal_err),
      .pwr_trn_width       (pwr_trn_width),
      .trn_pwr_narrow      (),
      .trn_pck_wlm_valid   (),
      .trn_pck_wlm_data    (),
      .pck_trn_wlm_ready   (pck_trn_wlm_ready),
      .upk_trn_wlm_valid   (upk_trn_wlm_valid),
      .upk_trn_wlm_width   (upk_trn_wlm_width),
      .upk_trn_wlm_epoch   (upk_trn_wlm_epoch),
      .rtx_trn_wlm_done    (rtx_trn_wlm_done),
      .cfg_width           (cfg_width),
      .cfg_spare_en        (cfg_spare_en),
      .cfg_auto_train      (cfg_auto_train),
      .cfg_train           (cfg_train),
      .cfg_retrain         (cfg_retrain),
      .cfg_disable         (cfg_disable),
      .reg_trn_fec_en      (reg_trn_fec_en),
      .trn_fec_on          (),
      .trn_reg_lstate      (lstate),
      .trn_reg_tx_width    (),
      .trn_reg_rx_width    (),
      .trn_reg_good        (),
      .trn_reg_rx_map      (),
      .trn_reg_reversed    (),
      .trn_reg_retrain     ()
  );

  localparam logic [3:0] ST_DOWN = 4'd0;
  localparam logic [3:0] ST_PLL = 4'd1;
  localparam logic [3:0] ST_REQ = 4'd2;
  localparam logic [3:0] ST_ALIGN = 4'd3;
  localparam logic [3:0] ST_ACTIVE = 4'd10;
  localparam logic [3:0] ST_SLEEP = 4'd11;

  // Unit state and the events the rules name
  logic [3:0] state;
  logic       keep;
  logic [7:0] epoch;
  logic       train_write;
  logic       down_evt;
  logic       training;
  logic       rx_notice;
  logic       rx_loss;
  logic [7:0] rx_epoch;
  logic       notice_current;
  logic       loss_kept;
  logic       loss_down;

  assign state          = u_dut.trn_state;
  assign keep           = u_dut.trn_keep;
  assign epoch          = u_dut.trn_epoch;
  assign train_write    = u_dut.trn_train_write;
  assign down_evt       = u_dut.trn_down_evt;
  assign training       = state != ST_DOWN && state != ST_ACTIVE && state != ST_SLEEP;
  assign rx_notice      = sbd_trn_valid && sbd_trn_msg[53:48] == CD_SB_REQ_TAKEN;
  assign rx_loss        = sbd_trn_valid &&
      (sbd_trn_msg[53:48] == CD_SB_LINK_DOWN || sbd_trn_msg[53:48] == CD_SB_RESET);
  assign rx_epoch       = sbd_trn_msg[15:8];
  assign notice_current = rx_notice && rx_epoch == epoch && training;
  assign loss_kept      = rx_loss && (keep || train_write) && !down_evt;
  assign loss_down      = (rx_loss || down_evt) && !loss_kept;

  // Previous cycle
  logic       seen;
  logic [3:0] state_q;
  logic       keep_q;
  logic [7:0] epoch_q;
  logic       training_q;
  logic       sleep_q;
  logic       resume_q;
  logic       write_q;
  logic       down_evt_q;
  logic       notice_current_q;
  logic       loss_kept_q;
  logic       loss_down_q;

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      seen             <= 1'b0;
      state_q          <= ST_DOWN;
      keep_q           <= 1'b0;
      epoch_q          <= '0;
      training_q       <= 1'b0;
      sleep_q          <= 1'b0;
      resume_q         <= 1'b0;
      write_q          <= 1'b0;
      down_evt_q       <= 1'b0;
      notice_current_q <= 1'b0;
      loss_kept_q      <= 1'b0;
      loss_down_q      <= 1'b0;
    end else begin
      seen             <= 1'b1;
      state_q          <= state;
      keep_q           <= keep;
      epoch_q          <= epoch;
      training_q       <= training;
      sleep_q          <= state == ST_SLEEP;
      resume_q         <= u_dut.trn_resume;
      write_q          <= train_write && !down_evt;
      down_evt_q       <= down_evt;
      notice_current_q <= notice_current && !train_write;
      loss_kept_q      <= loss_kept;
      loss_down_q      <= loss_down;
    end
  end

  logic req_answered;
  logic keep_fell;
  logic acked;

  assign req_answered = state == ST_ALIGN && state_q == ST_REQ;
  assign keep_fell    = seen && keep_q && !keep;

  // Our request taken in this training
  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) acked <= 1'b0;
    else if (state == ST_DOWN) acked <= 1'b0;
    else if (keep_fell && notice_current_q) acked <= 1'b1;
  end

`ifdef FORMAL
  // Start in reset
  logic fv_started = 1'b0;
  always_ff @(posedge lclk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!lrst_n);

  // The wake task looks deeper at a TRAIN written only in SLEEP, during a
  // wake or as ACTIVE enters SLEEP
`ifdef CD_FV_WAKE_TRAIN
  always_comb
    if (train_write)
      assume (state == ST_SLEEP || u_dut.trn_resume || (state == ST_ACTIVE && pwr_trn_sleep));
`endif
`endif

  // The keep flag falls only on a notice of the current epoch while training,
  // on the partner's request completing REQ, on reaching ACTIVE, or when
  // DISABLE or a fatal error takes the die DOWN
  `CD_FV_ASSERT(a_keep_fall, lclk, lrst_n,
                !keep_fell || notice_current_q || req_answered || link_up ||
                (down_evt_q && state == ST_DOWN))
  `CD_FV_ASSERT(a_keep_write, lclk, lrst_n, !(seen && write_q) || keep || req_answered || link_up)
  `CD_FV_ASSERT(a_keep_notice, lclk, lrst_n, !(seen && notice_current_q) || !keep)
  `CD_FV_ASSERT(a_keep_req, lclk, lrst_n, !req_answered || !keep)
  `CD_FV_ASSERT(a_keep_active, lclk, lrst_n, !link_up || !keep)

  // A loss from the partner while kept, or with TRAIN written in the same
  // cycle, restarts training at PLL as a link-layer reset. Every other loss,
  // and DISABLE, goes DOWN.
  `CD_FV_ASSERT(a_loss_kept, lclk, lrst_n,
                !(seen && loss_kept_q) || (lstate == CD_LST_WAIT_PLL && keep && u_dut.trn_llr))
  `CD_FV_ASSERT(a_loss_down, lclk, lrst_n, !(seen && loss_down_q) || (state == ST_DOWN && !keep))

  // The restart keeps the epoch of a training under way and takes the next
  // one from DOWN, ACTIVE or SLEEP
  `CD_FV_ASSERT(a_loss_epoch, lclk, lrst_n,
                !(seen && loss_kept_q) || epoch == epoch_q + (training_q ? 8'd0 : 8'd1))

  // REQ completes only with our TRAIN_REQ of the current epoch queued in
  // this step
  logic       step_req_sent;
  logic [7:0] step_req_epoch;
  logic [5:0] push_op;

  assign push_op = u_dut.q_msg[53:48];

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      step_req_sent  <= 1'b0;
      step_req_epoch <= '0;
    end else if (u_dut.q_push && (push_op == CD_SB_TRAIN_DONE || push_op == CD_SB_LINK_DOWN)) begin
      step_req_sent <= 1'b0;
    end else if (u_dut.q_push && push_op == CD_SB_TRAIN_REQ) begin
      step_req_sent  <= 1'b1;
      step_req_epoch <= u_dut.q_msg[15:8];
    end
  end

  `CD_FV_ASSERT(a_req_epoch, lclk, lrst_n,
                !req_answered || (step_req_sent && step_req_epoch == epoch))

`ifdef FORMAL
  // Induction helpers: the state code is a legal one, a kept TRAIN exists
  // only while training or in SLEEP, and REQ and a step's request go together
  `CD_FV_ASSERT(h_state, lclk, lrst_n, state <= ST_SLEEP)
  `CD_FV_ASSERT(h_keep, lclk, lrst_n, !keep || (state != ST_DOWN && state != ST_ACTIVE))
  `CD_FV_ASSERT(h_req_sent, lclk, lrst_n,
                state != ST_REQ || (step_req_sent && step_req_epoch == epoch) ||
                (u_dut.q_push && push_op == CD_SB_TRAIN_REQ && u_dut.q_msg[15:8] == epoch))
`endif

  // Reachability
  `CD_FV_COVER(c_notice_clears, lclk, lrst_n, keep_fell && notice_current_q)
  `CD_FV_COVER(c_loss_kept, lclk, lrst_n, seen && loss_kept_q && training_q && state_q != ST_PLL)
  `CD_FV_COVER(c_loss_after_ack, lclk, lrst_n, rx_loss && training && acked)
  `CD_FV_COVER(c_req_answered, lclk, lrst_n, req_answered && keep_q)
  `CD_FV_COVER(c_active, lclk, lrst_n, link_up && seen && state_q != ST_ACTIVE)
  `CD_FV_COVER(c_loss_sleep, lclk, lrst_n, seen && loss_kept_q && state_q == ST_SLEEP)
  `CD_FV_COVER(c_loss_wake, lclk, lrst_n, seen && loss_kept_q && resume_q)
  `CD_FV_COVER(c_req_adopt, lclk, lrst_n, state == ST_PLL && state_q == ST_REQ)

endmodule
