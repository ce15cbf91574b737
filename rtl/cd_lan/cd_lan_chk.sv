// Assertions and cover points for cd_lan

module cd_lan_chk (
    input logic        lclk,
    input logic        tclk,
    input logic        lrst_n,
    input logic        pwr_rtx_tx_on,
    input logic        lan_rtx_ready,
    input logic        lan_rtx_valid,
    input logic [ 2:0] trn_lan_tx_mode,
    input logic [ 2:0] trn_lan_rx_mode,
    input logic [ 1:0] trn_lan_tx_width,
    input logic [79:0] trn_lan_tx_map,
    input logic [ 1:0] trn_lan_rx_width,
    input logic [17:0] lan_trn_align_ok,
    input logic [17:0] lan_trn_ltest_ok,
    input logic        lan_trn_ltest_done,
    input logic        lan_trn_deskew_ok,
    input logic        lan_trn_sync_ok,
    input logic        lan_rtx_data_mode,
    input logic [17:0] lan_reg_lane_err,
    input logic        tx_sync_now,
    input logic [47:0] ds_delay,
    input logic [ 1:0] rx_phase,
    input logic [ 1:0] tx_width_q,
    input logic [ 1:0] rx_width_q
);

  localparam logic [2:0] M_QUIET = 3'd0;
  localparam logic [2:0] M_LTEST = 3'd2;
  localparam logic [2:0] M_MARKER = 3'd3;
  localparam logic [2:0] M_DATA = 3'd4;

  // Transmit gearbox: a beat is taken only in DATA mode with the lanes on,
  // and after a beat at x8 or x4 never in the next cycle
  a_ready_mode :
  assert property (@(posedge tclk) disable iff (!lrst_n)
    lan_rtx_ready |-> (trn_lan_tx_mode == M_DATA) && pwr_rtx_tx_on);

  a_ready_spacing :
  assert property (@(posedge tclk) disable iff (!lrst_n)
    lan_rtx_ready |=> (tx_width_q == 2'd0) || !lan_rtx_ready || tx_sync_now);

  // The transmit word select relies on the map taking lanes in increasing
  // order, so logical lane l is on physical lane l or above
  generate
    for (genvar l = 0; l < 16; l++) begin : g_map
      a_tx_map_order :
      assert property (@(posedge tclk) disable iff (!lrst_n)
        (trn_lan_tx_map[5*l+:5] != 5'd31) |-> (trn_lan_tx_map[5*l+:5] >= 5'(l)));
    end
  endgenerate

  a_sync_takes_beat :
  assert property (@(posedge tclk) disable iff (!lrst_n) tx_sync_now |-> lan_rtx_ready);

  // Receive side ordering of the training results
  a_rx_valid_mode :
  assert property (@(posedge lclk) disable iff (!lrst_n) lan_rtx_valid |-> $past(
      trn_lan_rx_mode == M_DATA
  ) && lan_trn_sync_ok);

  // cd_fec drops an open window when data mode falls, so no beat may arrive
  // outside it
  a_valid_data_mode :
  assert property (@(posedge lclk) disable iff (!lrst_n) lan_rtx_valid |-> lan_rtx_data_mode);

  a_sync_after_deskew :
  assert property (@(posedge lclk) disable iff (!lrst_n) lan_trn_sync_ok |-> lan_trn_deskew_ok);

  a_ltest_aligned :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    (lan_trn_ltest_ok & ~lan_trn_align_ok) == 18'b0);

  a_deskew_mode :
  assert property (@(posedge lclk) disable iff (!lrst_n) lan_trn_deskew_ok |-> $past(
      trn_lan_rx_mode == M_MARKER || trn_lan_rx_mode == M_DATA
  ));

  a_ltest_done_mode :
  assert property (@(posedge lclk) disable iff (!lrst_n) $rose(
      lan_trn_ltest_done
  ) |-> $past(
      trn_lan_rx_mode == M_LTEST
  ));

  a_no_lane_err_quiet :
  assert property (@(posedge lclk) disable iff (!lrst_n) $past(
      trn_lan_rx_mode == M_QUIET
  ) && $past(
      trn_lan_rx_mode, 2
  ) == M_QUIET |-> lan_reg_lane_err == 18'b0);

  // Deskew never exceeds four words
  generate
    for (genvar l = 0; l < 16; l++) begin : g_delay
      a_delay_max :
      assert property (@(posedge lclk) disable iff (!lrst_n) ds_delay[3*l+:3] <= 3'd4);
    end
  endgenerate

  a_rx_phase_width :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    (rx_width_q == 2'd0 |-> rx_phase == 2'd0) and (rx_width_q == 2'd1 |-> rx_phase <= 2'd1));

  // Cover points
  c_ready_x16 :
  cover property (@(posedge tclk) lan_rtx_ready && trn_lan_tx_width == 2'd0);
  c_ready_x8 :
  cover property (@(posedge tclk) lan_rtx_ready && trn_lan_tx_width == 2'd1);
  c_ready_x4 :
  cover property (@(posedge tclk) lan_rtx_ready && trn_lan_tx_width == 2'd2);
  c_valid_x4 :
  cover property (@(posedge lclk) lan_rtx_valid && trn_lan_rx_width == 2'd2);
  c_resync :
  cover property (@(posedge tclk) tx_sync_now && $past(!pwr_rtx_tx_on));
  c_skew_four :
  cover property (@(posedge lclk) lan_trn_deskew_ok && ds_delay[2:0] == 3'd4);
  c_lane_err :
  cover property (@(posedge lclk) lan_reg_lane_err != 18'b0);
  c_tx_width_switch :
  cover property (@(posedge tclk) pwr_rtx_tx_on && trn_lan_tx_mode == M_DATA && $past(
      tx_width_q
  ) != tx_width_q);
  c_rx_width_switch :
  cover property (@(posedge lclk) lan_trn_sync_ok && $past(rx_width_q, 2) != rx_width_q);
  c_sync_lost :
  cover property (@(posedge lclk) $fell(lan_trn_sync_ok) && trn_lan_rx_mode == M_DATA);

endmodule

bind cd_lan cd_lan_chk u_chk (
    .lclk              (lclk),
    .tclk              (tclk),
    .lrst_n            (lrst_n),
    .pwr_rtx_tx_on     (pwr_rtx_tx_on),
    .lan_rtx_ready     (lan_rtx_ready),
    .lan_rtx_valid     (lan_rtx_valid),
    .trn_lan_tx_mode   (trn_lan_tx_mode),
    .trn_lan_rx_mode   (trn_lan_rx_mode),
    .trn_lan_tx_width  (trn_lan_tx_width),
    .trn_lan_tx_map    (trn_lan_tx_map),
    .trn_lan_rx_width  (trn_lan_rx_width),
    .lan_trn_align_ok  (lan_trn_align_ok),
    .lan_trn_ltest_ok  (lan_trn_ltest_ok),
    .lan_trn_ltest_done(lan_trn_ltest_done),
    .lan_trn_deskew_ok (lan_trn_deskew_ok),
    .lan_trn_sync_ok   (lan_trn_sync_ok),
    .lan_rtx_data_mode (lan_rtx_data_mode),
    .lan_reg_lane_err  (lan_reg_lane_err),
    .tx_sync_now       (u_tx.tx_sync_now),
    .ds_delay          (u_rx.ds_delay),
    .rx_phase          (u_rx.rx_phase),
    .tx_width_q        (u_tx.tx_width_q),
    .rx_width_q        (u_rx.rx_width_q)
);
