// Formal harness for the Q-Channel of cd_pwr_qch

`include "cd_fv_defs.svh"

module cd_pwr_qch_fv (
    input logic        aclk,
    input logic        arst_n,
    input logic        qreqn_in,
    input logic        qch_quiet,
    input logic        qch_link_up,
    input logic        qch_asleep,
    input logic        qch_work,
    input logic        qch_retrain,
    input logic        qch_rx_full,
    input logic        qch_trn_down,
    input logic        lnk_in_reset,
    input logic [ 1:0] cfg_qstate,
    input logic [15:0] cfg_qaccept_to,
    input logic [15:0] cfg_qactive_idle,
    input logic        rx_valid,
    input logic [53:0] rx_msg,
    input logic        tx_ready,
    input logic        tx_pending,
    input logic        tx_req_start,
    input logic [ 1:0] rx_lost
);

  localparam int MSG_W = 54;

  logic             qreqn;
  logic             qacceptn;
  logic             qdeny;
  logic             qactive;
  logic             rx_ready;
  logic             tx_valid;
  logic [MSG_W-1:0] tx_msg;

  // Previous cycle, for the transition rules
  logic             seen;
  logic             last_qreqn;
  logic             last_qacceptn;
  logic             last_qdeny;
  logic             deep;
  logic             work_deep_q;
  logic             work_deep_qq;

  // A legal controller: QREQn falls only in Q_RUN (QACCEPTn high, QDENY low)
  // and rises only after an accept or a deny
  always_ff @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      qreqn <= 1'b1;
    end else if (qreqn && qacceptn && !qdeny) begin
      qreqn <= qreqn_in;
    end else if (!qreqn && (!qacceptn || qdeny)) begin
      qreqn <= qreqn_in;
    end
  end

  cd_pwr_qch #(
      .MSG_W(MSG_W)
  ) u_dut (
      .aclk            (aclk),
      .arst_n          (arst_n),
      .qreqn           (qreqn),
      .qacceptn        (qacceptn),
      .qdeny           (qdeny),
      .qactive         (qactive),
      .qch_quiet       (qch_quiet),
      .qch_link_up     (qch_link_up),
      .qch_asleep      (qch_asleep),
      .qch_work        (qch_work),
      .qch_retrain     (qch_retrain),
      .qch_rx_full     (qch_rx_full),
      .qch_trn_down    (qch_trn_down),
      .lnk_in_reset    (lnk_in_reset),
      .cfg_qstate      (cfg_qstate),
      .cfg_qaccept_to  (cfg_qaccept_to),
      .cfg_qactive_idle(cfg_qactive_idle),
      .rx_valid        (rx_valid),
      .rx_msg          (rx_msg),
      .rx_ready        (rx_ready),
      .tx_valid        (tx_valid),
      .tx_msg          (tx_msg),
      .tx_ready        (tx_ready),
      .tx_pending      (tx_pending),
      .tx_req_start    (tx_req_start),
      .rx_lost         (rx_lost),
      .qch_block       (),
      .qch_slp_req     (),
      .qch_off         (),
      .qch_override    (),
      .qch_hold        (),
      .qch_pwr_en      (),
      .qch_trn_wake    (),
      .qch_deep        (deep),
      .qch_busy        ()
  );

  always_ff @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      seen          <= 1'b0;
      last_qreqn    <= 1'b1;
      last_qacceptn <= 1'b1;
      last_qdeny    <= 1'b0;
      work_deep_q   <= 1'b0;
      work_deep_qq  <= 1'b0;
    end else begin
      seen          <= 1'b1;
      last_qreqn    <= qreqn;
      last_qacceptn <= qacceptn;
      last_qdeny    <= qdeny;
      work_deep_q   <= qch_work & deep;
      work_deep_qq  <= work_deep_q & deep;
    end
  end

`ifdef FORMAL
  // Start in reset
  logic fv_started = 1'b0;
  always_ff @(posedge aclk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!arst_n);
`endif

  // Never accept and deny together
  `CD_FV_ASSERT(a_accept_xor_deny, aclk, arst_n, qacceptn || !qdeny)

  // QACCEPTn falls only while QREQn is low, and rises only once it is high.
  // Each change answers the QREQn of the cycle before, because a controller
  // may move QREQn as soon as it sees the answer.
  `CD_FV_ASSERT(a_accept_fall, aclk, arst_n, !(seen && last_qacceptn && !qacceptn) || !last_qreqn)
  `CD_FV_ASSERT(a_accept_rise, aclk, arst_n, !(seen && !last_qacceptn && qacceptn) || last_qreqn)

  // QDENY rises only while QREQn is low and QACCEPTn high, and falls only
  // once QREQn is high again
  `CD_FV_ASSERT(a_deny_rise, aclk, arst_n,
                !(seen && !last_qdeny && qdeny) || (!last_qreqn && last_qacceptn))
  `CD_FV_ASSERT(a_deny_fall, aclk, arst_n, !(seen && last_qdeny && !qdeny) || last_qreqn)

  // Out of reset in Q_RUN
  `CD_FV_ASSERT(a_reset_run, aclk, arst_n, seen || (qacceptn && !qdeny))

  // Work seen while asleep raises QACTIVE two cycles later, with nothing
  // from the link domain but qch_work itself
  `CD_FV_ASSERT(a_work_qactive, aclk, arst_n, !work_deep_qq || qactive)

  // Reachability
  `CD_FV_COVER(c_accept, aclk, arst_n, !qacceptn)
  `CD_FV_COVER(c_deny, aclk, arst_n, qdeny)
  `CD_FV_COVER(c_exit, aclk, arst_n, seen && !last_qacceptn && qacceptn)
  `CD_FV_COVER(c_work_qactive, aclk, arst_n, work_deep_qq && !qacceptn)

endmodule
