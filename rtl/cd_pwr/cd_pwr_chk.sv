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
    input logic [2*LANES-1:0] phy_pwr_req,
    input logic [2*LANES-1:0] phy_pwr_ack,
    input logic [  LANES-1:0] phy_pll_lock,
    input logic               pwr_rtx_tx_on,
    input logic               pwr_tx_clk_en,
    input logic               rtx_pwr_tx_busy,
    input logic               trn_link_up,
    input logic               cfg_standby_en,
    input logic               pwr_lanes_off,
    input logic               pwr_reg_wake_valid,
    input logic [  LANES-1:0] trn_pwr_lane_en,
    input logic               pwr_trn_lanes_up,
    input logic               pwr_sbd_valid,
    input logic [  MSG_W-1:0] pwr_sbd_msg,
    input logic               sbd_pwr_ready
);

  // Q-Channel: every request is denied, and QDENY only follows QREQn
  a_never_accept :
  assert property (@(posedge aclk) disable iff (!arst_n) qacceptn);
  a_no_activity :
  assert property (@(posedge aclk) disable iff (!arst_n) !qactive);
  a_deny_needs_request :
  assert property (@(posedge aclk) disable iff (!arst_n) $rose(qdeny) |-> $past(!qreqn, 2));
  a_deny_ends :
  assert property (@(posedge aclk) disable iff (!arst_n) $fell(qdeny) |-> $past(qreqn, 2));

  // Lane requests stay at P0 or P1 in this version
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_req_p0_p1 :
    assert property (@(posedge lclk) disable iff (!lrst_n) phy_pwr_req[2*lane+1] == 1'b0);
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
  ) |-> $past(
      !rtx_pwr_tx_busy && trn_link_up && cfg_standby_en
  ));
  for (genvar lane = 0; lane < LANES; lane++) begin : g_wake
    a_wake_in_p0 :
    assert property (@(posedge lclk) disable iff (!lrst_n)
                     pwr_reg_wake_valid && trn_pwr_lane_en[lane] |->
                     $past(
        phy_pwr_ack[2*lane+:2] == 2'd0 && phy_pll_lock[lane]
    ));
  end

  // Sideband answers held until taken
  a_sbd_hold :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   pwr_sbd_valid && !sbd_pwr_ready |=> pwr_sbd_valid && $stable(
      pwr_sbd_msg
  ));

  c_deny :
  cover property (@(posedge aclk) disable iff (!arst_n) $rose(qdeny));
  c_lanes_up :
  cover property (@(posedge lclk) disable iff (!lrst_n) $rose(pwr_trn_lanes_up));

endmodule

bind cd_pwr cd_pwr_chk #(
    .LANES(LANES),
    .MSG_W(MSG_W)
) u_chk (.*);
