// Assertions for cd_pwr

module cd_pwr_chk #(
    parameter int LANES = 18,
    parameter int MSG_W = 54
) (
    input logic               aclk,
    input logic               arst_n,
    input logic               lclk,
    input logic               lrst_n,
    input logic               qreqn,
    input logic               qacceptn,
    input logic               qdeny,
    input logic               qactive,
    input logic               port_pwr_valid,
    input logic [2*LANES-1:0] phy_pwr_req,
    input logic [2*LANES-1:0] phy_pwr_ack,
    input logic [  LANES-1:0] phy_pll_lock,
    input logic               pwr_rtx_tx_on,
    input logic               pwr_tx_clk_en,
    input logic               rtx_pwr_tx_busy,
    input logic               trn_link_up,
    input logic               pwr_standby_en_l,
    input logic               pwr_lanes_off,
    input logic               pwr_reg_wake_valid,
    input logic [  LANES-1:0] trn_pwr_lane_en,
    input logic               pwr_trn_lanes_up,
    input logic               pwr_sbd_valid,
    input logic [  MSG_W-1:0] pwr_sbd_msg,
    input logic               sbd_pwr_ready,
    input logic               pwr_core_clk_en,
    input logic               pwr_lnk_hold,
    input logic               link_pwr_en,
    input logic               pwr_trn_sleep,
    input logic               pwr_slp_tx_off,
    input logic               pwr_slp_deep,
    input logic               pwr_qch_override,
    input logic               pwr_qch_deep,
    input logic [2*LANES-1:0] pwr_lane_req,
    input logic               cfg_wpol_en,
    input logic               pwr_stby_due,
    input logic               pwr_busy_l,
    input logic [        1:0] pwr_trn_width,
    input logic               pwr_port_block,
    input logic               pwr_qch_block,
    input logic               pwr_qch_busy,
    input logic               pwr_stby_active,
    input logic               pwr_stby_active_l,
    input logic               pwr_rx_full_l,
    input logic               pwr_link_up_q,
    input logic [        1:0] trn_pwr_rx_width,
    input logic [        1:0] pwr_rx_trained,
    input logic               pwr_trn_down_l
);

  localparam logic [5:0] OP_REQ = 6'h08;
  localparam logic [5:0] OP_ACCEPT = 6'h09;
  localparam logic [5:0] OP_WAKE = 6'h0C;

  // Q-Channel: never accept and deny together, deny only follows QREQn, and
  // accept only with the link domain asleep
  a_accept_or_deny :
  assert property (@(posedge aclk) disable iff (!arst_n) !(!qacceptn && qdeny));
  a_deny_needs_request :
  assert property (@(posedge aclk) disable iff (!arst_n) $rose(qdeny) |-> $past(!qreqn, 2));
  a_deny_ends :
  assert property (@(posedge aclk) disable iff (!arst_n) $fell(qdeny) |-> $past(qreqn, 2));
  a_accept_needs_request :
  assert property (@(posedge aclk) disable iff (!arst_n) $fell(qacceptn) |-> $past(!qreqn, 2));
  a_accept_asleep :
  assert property (@(posedge aclk) disable iff (!arst_n) $fell(qacceptn) |-> !pwr_core_clk_en);
  a_accept_ends :
  assert property (@(posedge aclk) disable iff (!arst_n) $rose(qacceptn) |-> $past(qreqn, 2));

  // Q-Channel order as the proof states it: each change of QACCEPTn or
  // QDENY answers the QREQn of the cycle before
  a_qch_accept_fall :
  assert property (@(posedge aclk) disable iff (!arst_n) $fell(qacceptn) |-> $past(!qreqn));
  a_qch_accept_rise :
  assert property (@(posedge aclk) disable iff (!arst_n) $rose(qacceptn) |-> $past(qreqn));
  a_qch_deny_rise :
  assert property (@(posedge aclk) disable iff (!arst_n) $rose(
      qdeny
  ) |-> $past(
      !qreqn && qacceptn
  ));
  a_qch_deny_fall :
  assert property (@(posedge aclk) disable iff (!arst_n) $fell(qdeny) |-> $past(qreqn));

  // OFF: the link domain is held in reset while unpowered, with P3 held from
  // aclk
  a_off_held :
  assert property (@(posedge aclk) disable iff (!arst_n) !link_pwr_en |-> pwr_lnk_hold);
  a_off_p3 :
  assert property (@(posedge aclk) disable iff (!arst_n) pwr_lnk_hold |-> pwr_qch_override &&
                   phy_pwr_req == {LANES{2'd3}});
  a_deep_state :
  assert property (@(posedge aclk) disable iff (!arst_n) pwr_lnk_hold |-> pwr_qch_deep);

  // SLEEP in the link domain: transmitter off before cd_trn parks, cd_trn
  // parked before the lanes go deep and the clock stops
  a_park_tx_off :
  assert property (@(posedge lclk) disable iff (!lrst_n) pwr_trn_sleep |-> !pwr_rtx_tx_on);
  a_deep_parked :
  assert property (@(posedge lclk) disable iff (!lrst_n) pwr_slp_deep |-> pwr_trn_sleep);
  a_gate_parked :
  assert property (@(posedge lclk) disable iff (!lrst_n) !pwr_core_clk_en |-> pwr_slp_deep);

  // Lane requests stay at P0 or P1 unless the link sleeps
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_req_p0_p1 :
    assert property (@(posedge lclk) disable iff (!lrst_n) $past(
        !pwr_slp_deep
    ) && !pwr_slp_deep |-> pwr_lane_req[2*lane+1] == 1'b0);
  end
  a_up_needs_lanes :
  assert property (@(posedge lclk) disable iff (!lrst_n) pwr_trn_lanes_up |-> $past(
      |trn_pwr_lane_en
  ));

  // STANDBY: the transmitter runs only with its clock and its lanes on, goes
  // off only when idle, and comes back only with every enabled lane in P0
  a_tx_needs_clock :
  assert property (@(posedge lclk) disable iff (!lrst_n) pwr_rtx_tx_on |-> pwr_tx_clk_en);
  a_tx_needs_lanes :
  assert property (@(posedge lclk) disable iff (!lrst_n) pwr_rtx_tx_on |-> !pwr_lanes_off);
  a_off_when_idle :
  assert property (@(posedge lclk) disable iff (!lrst_n) $fell(
      pwr_rtx_tx_on
  ) && !pwr_slp_tx_off |-> $past(
      !rtx_pwr_tx_busy && trn_link_up && pwr_standby_en_l
  ));
  for (genvar lane = 0; lane < LANES; lane++) begin : g_wake
    a_wake_in_p0 :
    assert property (@(posedge lclk) disable iff (!lrst_n)
                     pwr_reg_wake_valid && trn_pwr_lane_en[lane] |->
                     $past(
        phy_pwr_ack[2*lane+:2] == 2'd0 && phy_pll_lock[lane]
    ));
  end

  // Sideband messages held until taken, and a WAKE only around a sleep
  a_sbd_hold :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   pwr_sbd_valid && !sbd_pwr_ready |=> pwr_sbd_valid && $stable(
      pwr_sbd_msg
  ));

  // Ports: closed for exactly as long as the handshake is open, and closed
  // at lclk while the link domain is held in OFF or released from it
  a_block_open :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   pwr_qch_block == (cd_pwr.u_qch.qch_state != 4'd0));
  a_hold_block :
  assert property (@(posedge aclk) disable iff (!arst_n) pwr_qch_busy == pwr_qch_block);
  a_off_exit_block :
  assert property (@(posedge lclk) disable iff (!lrst_n) pwr_qch_override |-> pwr_port_block);

  // Synchronizer inputs come from flops of the decodes
  a_sync_stby :
  assert property (@(posedge lclk) disable iff (!lrst_n) ##1 pwr_stby_active_l == $past(
      pwr_stby_active
  ));
  a_sync_rx_full :
  assert property (@(posedge lclk) disable iff (!lrst_n) ##1 pwr_rx_full_l == $past(
      pwr_link_up_q && trn_pwr_rx_width == pwr_rx_trained
  ));
  a_sync_down :
  assert property (@(posedge lclk) disable iff (!lrst_n) ##1 pwr_trn_down_l == $past(
      trn_pwr_lane_en == '0
  ));

  // Work at the ports while asleep. The valids reach the aclk synchronizer
  // without an lclk flop, which is safe only because a valid, once up, stays
  // up while the ports are closed. A link loss in SLEEP reopens them for the
  // SLVERR answers, and a link reset may clear the SoC's lclk sources, so the
  // hold is checked only with the ports closed and the link domain out of
  // reset. QACTIVE must follow within five cycles whether lclk runs or not.
  a_work_held :
  assert property (@(posedge aclk) disable iff (!arst_n || !lrst_n)
                   pwr_qch_deep && pwr_port_block && $past(pwr_qch_deep && port_pwr_valid)
                   |-> port_pwr_valid);
  a_work_qactive :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   (pwr_qch_deep && port_pwr_valid) [* 5] |-> qactive);

  c_deny :
  cover property (@(posedge aclk) disable iff (!arst_n) $rose(qdeny));
  c_accept :
  cover property (@(posedge aclk) disable iff (!arst_n) $fell(qacceptn));
  c_off :
  cover property (@(posedge aclk) disable iff (!arst_n) $fell(link_pwr_en));
  c_qactive :
  cover property (@(posedge aclk) disable iff (!arst_n) $rose(qactive) && !qacceptn);
  c_send_req :
  cover property (@(posedge aclk) disable iff (!arst_n)
                  pwr_sbd_valid && sbd_pwr_ready && pwr_sbd_msg[MSG_W-1-:6] == OP_REQ);
  c_send_go :
  cover property (@(posedge aclk) disable iff (!arst_n)
                  pwr_sbd_valid && sbd_pwr_ready && pwr_sbd_msg[MSG_W-1-:6] == OP_ACCEPT);
  c_send_wake :
  cover property (@(posedge aclk) disable iff (!arst_n)
                  pwr_sbd_valid && sbd_pwr_ready && pwr_sbd_msg[MSG_W-1-:6] == OP_WAKE);
  c_lanes_up :
  cover property (@(posedge lclk) disable iff (!lrst_n) $rose(pwr_trn_lanes_up));

  // Width policy: x16 while off and ahead of STANDBY, and never x2
  a_wpol_off :
  assert property (@(posedge lclk) disable iff (!lrst_n) !cfg_wpol_en |=> pwr_trn_width == 2'd0);
  a_wpol_stby :
  assert property (@(posedge lclk) disable iff (!lrst_n)
                   pwr_stby_due && !pwr_busy_l |=> pwr_trn_width == 2'd0);

  // No width change starts during a SLEEP or OFF handshake
  logic wpol_held;
  assign wpol_held = pwr_busy_l && trn_link_up && cfg_wpol_en;
  a_wpol_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n) wpol_held |=> $stable(pwr_trn_width));
  a_wpol_legal :
  assert property (@(posedge lclk) disable iff (!lrst_n) pwr_trn_width != 2'd3);
  c_wpol_x8 :
  cover property (@(posedge lclk) disable iff (!lrst_n) pwr_trn_width == 2'd1);
  c_wpol_x4 :
  cover property (@(posedge lclk) disable iff (!lrst_n) pwr_trn_width == 2'd2);
  c_wpol_stby :
  cover property (@(posedge lclk) disable iff (!lrst_n) pwr_stby_due);

endmodule

bind cd_pwr cd_pwr_chk #(
    .LANES(LANES),
    .MSG_W(MSG_W)
) u_chk (.*);
