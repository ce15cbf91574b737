// Formal harness for the answers cd_reg owes the partner

`include "cd_fv_defs.svh"

module cd_reg_fv (
    input logic aclk,
    input logic arst_n,
    input logic lnk_in_reset,
    input logic [11:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input logic sbd_reg_valid,
    input logic [53:0] sbd_reg_msg,
    input logic sbd_reg_ready,
    input logic [2:0] trn_reg_lstate,
    input logic [1:0] trn_reg_tx_width,
    input logic [1:0] trn_reg_rx_width,
    input logic [17:0] trn_reg_good,
    input logic [79:0] trn_reg_rx_map,
    input logic trn_reg_reversed,
    input logic trn_reg_retrain,
    input logic trn_fec_on,
    input logic [4:0] pck_reg_tx_msg,
    input logic [4:0] upk_reg_rx_msg,
    input logic upk_reg_proto_err,
    input logic [6:0] rtx_reg_evt,
    input logic [17:0] lan_reg_lane_err,
    input logic axs_reg_slverr,
    input logic stm_reg_cut,
    input logic fec_reg_end,
    input logic [3:0] fec_reg_corrected,
    input logic fec_reg_uncorr,
    input logic [1:0] pwr_reg_pstate,
    input logic pwr_reg_wake_valid,
    input logic [15:0] pwr_reg_wake_lat,
    input logic sbd_up,
    input logic sbd_reg_err,
    input logic sbd_reg_lost,
    input logic sbd_reg_flush
);

  `include "cd_msg_defs.vh"

  localparam int MSG_W = CD_SB_MSG_W;

  logic             reg_sbd_ready;
  logic             reg_sbd_valid;
  logic [MSG_W-1:0] reg_sbd_msg;

  cd_reg #(
      .MSG_W(MSG_W)
  ) u_dut (
      .aclk               (aclk),
      .arst_n             (arst_n),
      .lclk               (aclk),
      .lrst_n             (arst_n),
      .lnk_in_reset       (lnk_in_reset),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .sbd_reg_valid      (sbd_reg_valid),
      .sbd_reg_msg        (sbd_reg_msg),
      .sbd_reg_ready      (sbd_reg_ready),
      .trn_reg_lstate     (trn_reg_lstate),
      .trn_reg_tx_width   (trn_reg_tx_width),
      .trn_reg_rx_width   (trn_reg_rx_width),
      .trn_reg_good       (trn_reg_good),
      .trn_reg_rx_map     (trn_reg_rx_map),
      .trn_reg_reversed   (trn_reg_reversed),
      .trn_reg_retrain    (trn_reg_retrain),
      .trn_fec_on         (trn_fec_on),
      .pck_reg_tx_msg     (pck_reg_tx_msg),
      .upk_reg_rx_msg     (upk_reg_rx_msg),
      .upk_reg_proto_err  (upk_reg_proto_err),
      .rtx_reg_evt        (rtx_reg_evt),
      .lan_reg_lane_err   (lan_reg_lane_err),
      .axs_reg_slverr     (axs_reg_slverr),
      .stm_reg_cut        (stm_reg_cut),
      .fec_reg_end        (fec_reg_end),
      .fec_reg_corrected  (fec_reg_corrected),
      .fec_reg_uncorr     (fec_reg_uncorr),
      .pwr_reg_pstate     (pwr_reg_pstate),
      .pwr_reg_wake_valid (pwr_reg_wake_valid),
      .pwr_reg_wake_lat   (pwr_reg_wake_lat),
      .pwr_reg_clk_en     (1'b1),
      .sbd_up             (sbd_up),
      .sbd_reg_err        (sbd_reg_err),
      .sbd_reg_lost       (sbd_reg_lost),
      .sbd_reg_flush      (sbd_reg_flush),
      .prdata             (),
      .pready             (),
      .pslverr            (),
      .irq                (),
      .reg_sbd_ready      (reg_sbd_ready),
      .reg_sbd_valid      (reg_sbd_valid),
      .reg_sbd_msg        (reg_sbd_msg),
      .cfg_width          (),
      .cfg_spare_en       (),
      .cfg_wpol_en        (),
      .cfg_xmon_en        (),
      .cfg_auto_train     (),
      .cfg_train          (),
      .cfg_retrain        (),
      .cfg_disable        (),
      .cfg_crd_alloc      (),
      .cfg_pool_cap       (),
      .cfg_wrr            (),
      .cfg_replay_timeout (),
      .cfg_ack_coalesce   (),
      .cfg_retrain_thresh (),
      .cfg_crd_poll       (),
      .cfg_st_flush       (),
      .cfg_idle_timer     (),
      .cfg_wpol_window    (),
      .cfg_wpol_thr       (),
      .cfg_qstate         (),
      .cfg_standby_en     (),
      .cfg_qaccept_to     (),
      .cfg_qactive_idle   (),
      .reg_trn_fec_en     (),
      .cfg_lt_thresh      ()
  );

  // Requests taken from the partner and answers handed back
  logic [5:0] in_op;
  logic       take_request;
  logic       answer_out;
  logic       out_answer;

  assign in_op = sbd_reg_msg[MSG_W-1-:6];
  assign take_request = sbd_reg_valid && reg_sbd_ready &&
      (in_op == CD_SB_REG_RD || in_op == CD_SB_REG_WR);
  assign out_answer = reg_sbd_valid && reg_sbd_msg[MSG_W-1-:6] == CD_SB_REG_RESP;
  assign answer_out = out_answer && sbd_reg_ready;

  // Reference: answers owed since the partner's last RESET. An answer handed
  // over in the cycle of the RESET is dropped by cd_sbd.
  logic [1:0] owed;

  always_ff @(posedge aclk or negedge arst_n) begin
    if (!arst_n) owed <= 2'd0;
    else if (sbd_reg_flush) owed <= 2'd0;
    else owed <= owed + 2'(take_request) - 2'(answer_out);
  end

`ifdef FORMAL
  // Start in reset
  logic fv_started = 1'b0;
  always_ff @(posedge aclk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!arst_n);
`endif

  // No answer without a request of the partner since its last RESET, and
  // no more than one per request
  `CD_FV_ASSERT(a_answer_owed, aclk, arst_n, !(answer_out && !sbd_reg_flush) || owed != 2'd0)
  `CD_FV_ASSERT(a_owed_bound, aclk, arst_n, owed != 2'd3 || !take_request)

`ifdef FORMAL
  // Induction helpers: every answer owed sits in exactly one place, a
  // counter read waits only for a request in the slot with no answer ahead
  // of it, and our own request is never taken for an answer
  `CD_FV_ASSERT(h_owed, aclk, arst_n,
                owed == 2'(u_dut.reg_rmt_in_valid) + 2'(u_dut.reg_rsp_valid) + 2'(out_answer))
  `CD_FV_ASSERT(h_wait, aclk, arst_n,
                !u_dut.reg_rmt_in_wait || (u_dut.reg_rmt_in_valid && !u_dut.reg_rsp_valid))
  `CD_FV_ASSERT(h_request, aclk, arst_n, u_dut.reg_req_msg[MSG_W-1-:6] != CD_SB_REG_RESP)
`endif

  // Reachability
  `CD_FV_COVER(c_three_owed, aclk, arst_n, owed == 2'd3)
  `CD_FV_COVER(c_answer_dropped, aclk, arst_n, sbd_reg_flush && out_answer)
  `CD_FV_COVER(c_counter_dropped, aclk, arst_n, sbd_reg_flush && u_dut.reg_rmt_in_wait)

endmodule
