// One die around cd_pwr: resets and clock gate as in cd_top, a PHY power
// model, a link-state model in place of cd_trn and a traffic model that
// drives the idle reports

module tb_cd_pwr_die #(
    parameter int LANES = 18,
    parameter int MSG_W = 54,
    parameter string NAME = "A"
) (
    input  logic             lclk,
    input  logic             soc_clk,
    input  logic             aclk,
    input  logic             tb_rst_n,
    input  logic             lrst_in_n,
    input  logic             arst_in_n,
    input  logic             qreqn,
    output logic             qacceptn,
    output logic             qdeny,
    output logic             qactive,
    output logic             pwr_sbd_valid,
    output logic [MSG_W-1:0] pwr_sbd_msg,
    input  logic             sbd_pwr_ready,
    input  logic             sbd_pwr_busy,
    input  logic             sbd_pwr_req_start,
    input  logic             sbd_pwr_valid,
    input  logic [MSG_W-1:0] sbd_pwr_msg,
    output logic             pwr_sbd_ready,
    input  logic [      1:0] cfg_qstate,
    input  logic             cfg_standby_en,
    input  logic [     15:0] cfg_idle_timer,
    input  logic [     15:0] cfg_qaccept_to,
    input  logic [     15:0] cfg_qactive_idle,
    input  int               phy_wake,
    input  int               phy_park_skew,
    input  logic             work_in,
    input  logic             sink_stall,
    input  logic             train_go,
    input  logic             retrain_go,
    input  logic             disable_in,
    input  logic             link_down_rx,
    input  logic [      1:0] far_trn_state,
    input  logic             far_lanes_up,
    input  logic             far_fresh,
    input  logic             far_reset,
    input  int               far_sent,
    input  int               far_acks,
    output logic [      1:0] trn_state,
    output logic             lanes_up,
    output logic             fresh,
    output logic             ext_reset,
    output int               sent,
    output int               acks,
    output int               downs,
    output int               errors
);

  localparam logic [1:0] T_DOWN = 2'd0;
  localparam logic [1:0] T_TRAIN = 2'd1;
  localparam logic [1:0] T_ACTIVE = 2'd2;
  localparam logic [1:0] T_SLEEP = 2'd3;
  localparam int TRAIN_CYCLES = 40;
  localparam int LOCAL_CYCLES = 5;
  localparam int SEND_CYCLES = 8;
  localparam int RECEIVE_CYCLES = 8;
  localparam int ACK_CYCLES = 4;

  // Resets, clock gate and power hold, as cd_top connects them
  logic arst_n;
  logic lrst_n;
  logic lrst_raw_n;
  logic lrst_arst_n;
  logic lrst_seen;
  logic lnk_in_reset;
  logic lclk_core;
  logic pwr_core_clk_en;
  logic pwr_tx_clk_en;
  logic pwr_lnk_hold;
  logic link_pwr_en;

  cd_rst_sync u_arst_sync (
      .clk      (aclk),
      .rst_in_n (arst_in_n),
      .rst_out_n(arst_n)
  );

  assign lrst_raw_n = lrst_in_n & arst_in_n & ~pwr_lnk_hold;

  // The link reset is released only after lnk_in_reset has come back to lclk
  cd_rst_sync u_lrst_arst_sync (
      .clk      (lclk),
      .rst_in_n (arst_n),
      .rst_out_n(lrst_arst_n)
  );

  // arst_n comes from a synchronizer and can start low, and then this copy
  // sees no edge and resets only at its first clock. Check it from the second.
  initial begin
    $assertoff(0, u_lrst_arst_sync);
    @(posedge lclk);
    @(negedge lclk);
    $asserton(0, u_lrst_arst_sync);
  end

  cd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_lrst_seen_sync (
      .clk  (lclk),
      .rst_n(lrst_arst_n),
      .d    (lnk_in_reset),
      .q    (lrst_seen)
  );

  cd_rst_sync_hold u_lrst_sync (
      .clk       (lclk),
      .rst_in_n  (lrst_raw_n),
      .release_ok(lrst_seen),
      .rst_out_n (lrst_n)
  );

  cd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_lnk_rst_sync (
      .clk  (aclk),
      .rst_n(arst_n),
      .d    (~lrst_n),
      .q    (lnk_in_reset)
  );

  cd_clk_gate u_cg_core (
      .clk_in (lclk),
      .en     (pwr_core_clk_en),
      .test_en(1'b0),
      .clk_out(lclk_core)
  );

  // Device under test
  logic [2*LANES-1:0] phy_pwr_req;
  logic [2*LANES-1:0] phy_pwr_ack;
  logic [  LANES-1:0] phy_pll_lock;
  logic [  LANES-1:0] trn_pwr_lane_en;
  logic               trn_link_up;
  logic               pwr_trn_sleep;
  logic               pwr_trn_wake;
  logic               pwr_trn_hold;
  logic               pwr_rtx_tx_on;
  logic               rtx_pwr_tx_busy;
  logic               pwr_port_block;
  logic               port_pwr_valid;
  logic               axs_pwr_idle;
  logic               upk_pwr_idle;
  logic               rtx_pwr_idle;
  logic [        1:0] pwr_reg_pstate;
  logic               pwr_reg_wake_valid;
  logic [       15:0] pwr_reg_wake_lat;

  cd_pwr #(
      .LANES(LANES),
      .MSG_W(MSG_W)
  ) u_pwr (
      .aclk              (aclk),
      .arst_n            (arst_n),
      .lclk              (lclk),
      .lrst_n            (lrst_n),
      .lnk_in_reset      (lnk_in_reset),
      .port_pwr_valid    (port_pwr_valid),
      .qreqn             (qreqn),
      .qacceptn          (qacceptn),
      .qdeny             (qdeny),
      .qactive           (qactive),
      .phy_pwr_req       (phy_pwr_req),
      .phy_pwr_ack       (phy_pwr_ack),
      .phy_pll_lock      (phy_pll_lock),
      .pwr_core_clk_en   (pwr_core_clk_en),
      .pwr_tx_clk_en     (pwr_tx_clk_en),
      .pwr_lnk_hold      (pwr_lnk_hold),
      .link_pwr_en       (link_pwr_en),
      .trn_pwr_lane_en   (trn_pwr_lane_en),
      .pwr_trn_lanes_up  (lanes_up),
      .pwr_trn_sleep     (pwr_trn_sleep),
      .pwr_trn_wake      (pwr_trn_wake),
      .pwr_trn_hold      (pwr_trn_hold),
      .trn_link_up       (trn_link_up),
      .cfg_retrain       (retrain_go),
      .rtx_pwr_retrain   (1'b0),
      .pwr_rtx_tx_on     (pwr_rtx_tx_on),
      .rtx_pwr_tx_busy   (rtx_pwr_tx_busy),
      .pwr_port_block    (pwr_port_block),
      .axs_pwr_idle      (axs_pwr_idle),
      .axm_pwr_idle      (1'b1),
      .stm_pwr_idle      (1'b1),
      .pck_pwr_idle      (axs_pwr_idle),
      .upk_pwr_idle      (upk_pwr_idle),
      .crd_pwr_idle      (1'b1),
      .rtx_pwr_idle      (rtx_pwr_idle),
      .rtx_pwr_flit_sent (1'b0),
      .rtx_pwr_flit_acc  (1'b0),
      .pck_pwr_wlm       (1'b0),
      .rtx_pwr_new_ready (1'b0),
      .rtx_pwr_lm_replay (1'b0),
      .upk_pwr_wlm       (1'b0),
      .pck_pwr_backlog   (9'd0),
      .trn_pwr_narrow    (1'b0),
      .trn_pwr_tx_width  (2'b00),
      .trn_pwr_rx_width  (2'b00),
      .pwr_trn_width     (),
      .sbd_pwr_valid     (sbd_pwr_valid),
      .sbd_pwr_msg       (sbd_pwr_msg),
      .pwr_sbd_ready     (pwr_sbd_ready),
      .pwr_sbd_valid     (pwr_sbd_valid),
      .pwr_sbd_msg       (pwr_sbd_msg),
      .sbd_pwr_ready     (sbd_pwr_ready),
      .sbd_pwr_busy      (sbd_pwr_busy),
      .sbd_pwr_req_start (sbd_pwr_req_start),
      .sbd_pwr_lost      ({1'b0, link_down_rx}),
      .cfg_wpol_en       (1'b0),
      .cfg_idle_timer    (cfg_idle_timer),
      .cfg_wpol_window   (16'd1024),
      .cfg_wpol_thr      (32'h0010_0C1E),
      .cfg_qstate        (cfg_qstate),
      .cfg_standby_en    (cfg_standby_en),
      .cfg_qaccept_to    (cfg_qaccept_to),
      .cfg_qactive_idle  (cfg_qactive_idle),
      .pwr_reg_pstate    (pwr_reg_pstate),
      .pwr_reg_wake_valid(pwr_reg_wake_valid),
      .pwr_reg_wake_lat  (pwr_reg_wake_lat)
  );

  // PHY power model: P1 to P0 takes phy_wake cycles plus up to two of lane
  // skew, a relock from P2 or P3 much longer, and the PLL is off in P2 and P3.
  // Entry into P2 or P3 takes 8 cycles plus phy_park_skew times the lane
  // number modulo 4.
  logic [1:0] phy_target[LANES];
  int phy_count[LANES];

  function automatic int phy_delay(logic [1:0] from, logic [1:0] to, int lane);
    if (to == 2'd0 && from == 2'd1) return phy_wake + (lane % 3);
    if (to <= 2'd1 && from == 2'd2) return 120;
    if (to <= 2'd1 && from == 2'd3) return 240;
    if (to == 2'd1) return 4;
    return 8 + phy_park_skew * (lane % 4);
  endfunction

  always @(posedge lclk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        phy_target[l] <= 2'd1;
        phy_count[l] <= 0;
        phy_pwr_ack[2*l+:2] <= 2'd1;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (phy_pwr_req[2*l+:2] != phy_target[l]) begin
          phy_target[l] <= phy_pwr_req[2*l+:2];
          phy_count[l]  <= phy_delay(phy_pwr_ack[2*l+:2], phy_pwr_req[2*l+:2], l);
        end else if (phy_pwr_ack[2*l+:2] != phy_target[l]) begin
          if (phy_count[l] <= 1) phy_pwr_ack[2*l+:2] <= phy_target[l];
          else phy_count[l] <= phy_count[l] - 1;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) phy_pll_lock[l] = (phy_pwr_ack[2*l+:2] <= 2'd1);
  end

  // Link-state model in place of cd_trn, on the gated clock
  int   train_count;
  logic wake_seen_q;
  int   resumes;
  int   reinits;
  int   sleeps;
  int   retrains;
  logic retrain_owed;
  logic disable_q;
  int   losses;
  int   losses_taken;

  int   active_age;

  // The partner's LINK_DOWN, as cd_sbd delivers it to cd_trn, waits for the
  // gated clock
  always @(posedge aclk) begin
    if (link_down_rx) losses <= losses + 1;
  end

  // Training completes against a partner that trains too, or that has just
  // finished. A partner still up from before never completes it.
  wire  far_ready = far_fresh || (far_trn_state == T_TRAIN && far_lanes_up);

  assign fresh = (trn_state == T_ACTIVE) && (active_age < 200);
  assign ext_reset = !lrst_in_n || !arst_in_n;

  always @(posedge lclk_core or negedge lrst_n) begin
    if (!lrst_n) begin
      trn_state    <= T_DOWN;
      train_count  <= 0;
      active_age   <= 0;
      wake_seen_q  <= 1'b0;
      retrain_owed <= 1'b0;
      disable_q    <= 1'b0;
      losses_taken <= losses;
    end else begin
      wake_seen_q  <= pwr_trn_wake;
      retrain_owed <= 1'b0;
      disable_q    <= disable_in;
      active_age   <= (trn_state == T_ACTIVE) ? active_age + 1 : 0;
      if (losses_taken != losses) losses_taken <= losses;
      // DISABLE and the partner's LINK_DOWN take the link DOWN from any state,
      // as in cd_trn, and DISABLE sends LINK_DOWN
      if (trn_state != T_DOWN && disable_in && !disable_q) begin
        trn_state <= T_DOWN;
        downs     <= downs + 1;
      end else if (trn_state != T_DOWN && losses_taken != losses) begin
        trn_state <= T_DOWN;
      end else begin
        case (trn_state)
          T_DOWN: begin
            train_count <= 0;
            if (train_go || (pwr_trn_wake && !wake_seen_q)) begin
              trn_state <= T_TRAIN;
              reinits   <= reinits + 1;
            end
          end
          T_TRAIN: begin
            if (far_reset) begin
              trn_state <= T_DOWN;
            end else if (lanes_up && far_ready) begin
              train_count <= train_count + 1;
              if (train_count == TRAIN_CYCLES) trn_state <= T_ACTIVE;
            end else begin
              train_count <= 0;
            end
          end
          T_ACTIVE: begin
            train_count <= 0;
            if (far_reset) begin
              trn_state <= T_DOWN;
            end else if (pwr_trn_sleep) begin
              trn_state <= T_SLEEP;
              sleeps    <= sleeps + 1;
            end else if ((retrain_go || retrain_owed) && !pwr_trn_hold) begin
              // Our own retrain, held as cd_trn holds it during a handshake
              trn_state <= T_TRAIN;
              retrains  <= retrains + 1;
            end else if (retrain_go || retrain_owed) begin
              retrain_owed <= 1'b1;
            end else if (far_trn_state == T_TRAIN && !fresh) begin
              // The partner's retrain reaches us as its TRAIN_REQ
              trn_state <= T_TRAIN;
            end
          end
          default: begin
            if (!pwr_trn_sleep) begin
              trn_state <= T_TRAIN;
              resumes   <= resumes + 1;
            end
          end
        endcase
      end
    end
  end

  assign trn_pwr_lane_en = (trn_state == T_DOWN) ? '0 : '1;
  assign trn_link_up = (trn_state == T_ACTIVE);

  // Traffic. Requests queue at the port (SoC side, never reset) and are taken
  // one job at a time when the port is open and the link is up. A job is
  // staged locally, sent while the transmitter is on, received by the
  // partner and kept for replay until the partner's ACK has been sent.
  int   generated;
  int   admitted;
  int   done;
  int   lost;
  int   job_stage;
  int   job_count;
  int   rx_seen;
  int   rx_count;
  int   acks_seen;
  logic ack_owed;
  int   ack_count;

  // The SoC's master keeps its own clock while it stops ours
  always @(posedge soc_clk or negedge tb_rst_n) begin
    if (!tb_rst_n) generated <= 0;
    else if (work_in) generated <= generated + 1;
  end

  assign port_pwr_valid = (generated != admitted);

  always @(posedge lclk_core or negedge lrst_n) begin
    if (!lrst_n) begin
      if (job_stage != 0) lost <= lost + 1;
      job_stage <= 0;
      job_count <= 0;
      rx_count  <= 0;
      ack_owed  <= 1'b0;
      ack_count <= 0;
      rx_seen   <= far_sent;
      acks_seen <= far_acks;
    end else if (trn_state == T_DOWN) begin
      if (job_stage != 0) lost <= lost + 1;
      job_stage <= 0;
      rx_count  <= 0;
      ack_owed  <= 1'b0;
      rx_seen   <= far_sent;
      acks_seen <= far_acks;
    end else begin
      case (job_stage)
        0: begin
          if (generated != admitted && !pwr_port_block && trn_link_up) begin
            admitted  <= admitted + 1;
            job_stage <= 1;
            job_count <= 0;
          end
        end
        1: begin
          job_count <= job_count + 1;
          if (job_count == LOCAL_CYCLES) begin
            job_stage <= 2;
            job_count <= 0;
          end
        end
        2: begin
          if (pwr_rtx_tx_on && trn_link_up) begin
            job_count <= job_count + 1;
            if (job_count == SEND_CYCLES) begin
              sent      <= sent + 1;
              job_stage <= 3;
            end
          end
        end
        default: begin
          if (far_acks != acks_seen) begin
            acks_seen <= acks_seen + 1;
            done      <= done + 1;
            job_stage <= 0;
          end
        end
      endcase

      if (rx_count == 0 && !ack_owed && far_sent != rx_seen) begin
        rx_seen  <= rx_seen + 1;
        rx_count <= RECEIVE_CYCLES;
      end else if (rx_count > 1 || (rx_count == 1 && !sink_stall)) begin
        rx_count <= rx_count - 1;
        if (rx_count == 1) begin
          ack_owed  <= 1'b1;
          ack_count <= 0;
        end
      end

      if (ack_owed && pwr_rtx_tx_on && trn_link_up) begin
        ack_count <= ack_count + 1;
        if (ack_count == ACK_CYCLES) begin
          acks     <= acks + 1;
          ack_owed <= 1'b0;
        end
      end
    end
  end

  assign axs_pwr_idle    = (job_stage != 1);
  assign rtx_pwr_tx_busy = (job_stage == 2) || ack_owed;
  assign rtx_pwr_idle    = (job_stage < 2);
  assign upk_pwr_idle    = (rx_count == 0) && !sink_stall;

  initial begin
    sent = 0;
    acks = 0;
    downs = 0;
    losses = 0;
    errors = 0;
    resumes = 0;
    reinits = 0;
    sleeps = 0;
    retrains = 0;
    admitted = 0;
    done = 0;
    lost = 0;
  end

  // Nothing may be in flight to or from a die whose link domain is asleep
  always @(posedge lclk) begin
    if (tb_rst_n && lrst_n && !pwr_core_clk_en) begin
      if (job_stage != 0 || rx_count != 0 || ack_owed || far_sent != rx_seen) begin
        $display("ERROR die %s asleep with work in flight (job %0d rx %0d ack %0d far %0d/%0d)",
                 NAME, job_stage, rx_count, ack_owed, far_sent, rx_seen);
        errors++;
      end
    end
  end

endmodule
