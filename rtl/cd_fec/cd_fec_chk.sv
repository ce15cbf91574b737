// Assertions for cd_fec, bound into every instance

module cd_fec_chk (
    input logic         lclk,
    input logic         lrst_n,
    input logic         cfg_fec_en,
    input logic         trn_link_up,
    input logic         rtx_fec_valid,
    input logic         rtx_fec_sof,
    input logic [511:0] rtx_fec_data,
    input logic         fec_lan_valid,
    input logic [511:0] fec_lan_data,
    input logic         lan_fec_ready,
    input logic         tx_in_flit,
    input logic         lan_fec_data_mode,
    input logic         fec_rtx_valid,
    input logic         fec_rtx_flit,
    input logic [  1:0] fec_rtx_beat,
    input logic         fec_rtx_resend,
    input logic         fec_rtx_end,
    input logic         fec_rtx_drop,
    input logic         fec_rtx_uncorr,
    input logic [  3:0] fec_rtx_corrected,
    input logic         rx_corr,
    input logic         rx_wr_en,
    input logic [  4:0] rx_wr_ptr,
    input logic [  4:0] rx_rd_ptr
);

  localparam int HOLD_DEPTH = 16;
  localparam int DRAIN_CYCLES = 32;

  default clocking cb @(posedge lclk);
  endclocking

  default disable iff (!lrst_n);

  // Transmit handshake. cd_rtx withdraws a beat only when it cuts a flit,
  // and idle beats always follow a cut.
  a_tx_hold :
  assert property (rtx_fec_valid && !lan_fec_ready |=>
                   !rtx_fec_valid || ($stable(rtx_fec_sof) && $stable(rtx_fec_data)));

  a_tx_sof_valid :
  assert property (rtx_fec_sof |-> rtx_fec_valid);

  a_tx_beat_order :
  assert property (tx_in_flit && lan_fec_ready && rtx_fec_valid |-> !rtx_fec_sof);

  a_tx_out_hold :
  assert property (cfg_fec_en && !lan_fec_ready && trn_link_up && $stable(cfg_fec_en) |=>
                   $stable(fec_lan_valid) && $stable(fec_lan_data));

  // Receive window order
  logic       chk_open;
  logic [1:0] chk_next;
  logic       chk_open_resend;
  logic       chk_fast_open;

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      chk_open        <= 1'b0;
      chk_next        <= 2'd0;
      chk_open_resend <= 1'b0;
    end else if (fec_rtx_valid && fec_rtx_flit) begin
      chk_open        <= (fec_rtx_beat != 2'd3);
      chk_next        <= fec_rtx_beat + 2'd1;
      chk_open_resend <= fec_rtx_resend;
    end else if (fec_rtx_end) begin
      chk_open <= 1'b0;
    end
  end

  // A window on the fast path that has had neither its beat 3 nor a cut
  assign chk_fast_open = (fec_rtx_valid && fec_rtx_flit) ?
      (!fec_rtx_resend && fec_rtx_beat != 2'd3) : (chk_open && !chk_open_resend && !fec_rtx_end);

  a_rx_beat_order :
  assert property (fec_rtx_valid && fec_rtx_flit |->
                   fec_rtx_beat == (chk_open ? chk_next : 2'd0));

  a_rx_idle_outside :
  assert property (fec_rtx_valid && !fec_rtx_flit |-> !chk_open);

  a_rx_end_after_last :
  assert property (fec_rtx_valid && fec_rtx_flit && fec_rtx_beat == 2'd3 |=> fec_rtx_end);

  a_rx_end_reason :
  assert property (fec_rtx_end |->
                   $past(fec_rtx_valid && fec_rtx_flit && fec_rtx_beat == 2'd3) ||
                   ($past(!lan_fec_data_mode) && fec_rtx_drop));

  a_rx_cut_end :
  assert property (!lan_fec_data_mode && chk_fast_open |=> fec_rtx_end && fec_rtx_drop);

  // Out of data mode only the correction path sends
  a_rx_drain_only :
  assert property (!lan_fec_data_mode |=> !fec_rtx_valid || fec_rtx_resend);

  a_rx_flags_with_end :
  assert property (!fec_rtx_end |-> !fec_rtx_drop && !fec_rtx_uncorr && fec_rtx_corrected == 4'd0);

  a_rx_corrected_range :
  assert property (fec_rtx_corrected <= 4'd8 && !(fec_rtx_uncorr && fec_rtx_corrected != 4'd0));

  // A drain that began with FEC on may still be under way when it goes off
  a_rx_fec_off_clean :
  assert property (!cfg_fec_en && $past(!cfg_fec_en) && !rx_corr && $past(!rx_corr) |->
                   !fec_rtx_resend && !fec_rtx_uncorr && fec_rtx_corrected == 4'd0);

  // Correction path
  a_rx_resend_whole :
  assert property (fec_rtx_valid && fec_rtx_resend && fec_rtx_flit && fec_rtx_beat != 2'd3 |=>
                   fec_rtx_valid && fec_rtx_resend && fec_rtx_flit);

  // The fast path takes over at an idle beat, or once a drain has emptied the
  // buffer out of data mode
  a_rx_fast_at_idle :
  assert property ($fell(rx_corr) |->
                   $past(!lan_fec_data_mode) || (fec_rtx_valid && !fec_rtx_flit && !fec_rtx_resend));

  // Out of data mode the hold buffer empties within a bound that the unit
  // reference relies on
  int chk_low_cycles;

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      chk_low_cycles <= 0;
    end else if (lan_fec_data_mode) begin
      chk_low_cycles <= 0;
    end else if (chk_low_cycles != DRAIN_CYCLES) begin
      chk_low_cycles <= chk_low_cycles + 1;
    end
  end

  a_rx_drain_ends :
  assert property (chk_low_cycles == DRAIN_CYCLES |-> !rx_corr);

  a_rx_hold_room :
  assert property (rx_corr && rx_wr_en |-> 5'(rx_wr_ptr - rx_rd_ptr) < 5'(HOLD_DEPTH));

  c_rx_resend :
  cover property (fec_rtx_end && fec_rtx_corrected != 4'd0);

  c_rx_back_to_fast :
  cover property ($fell(rx_corr) && $past(lan_fec_data_mode));

  c_rx_drained :
  cover property ($fell(rx_corr) && $past(!lan_fec_data_mode));

  c_rx_drain_verdict :
  cover property (fec_rtx_end && fec_rtx_uncorr && $past(!lan_fec_data_mode));

endmodule

bind cd_fec cd_fec_chk u_cd_fec_chk (
    .lclk             (lclk),
    .lrst_n           (lrst_n),
    .cfg_fec_en       (cfg_fec_en),
    .trn_link_up      (trn_link_up),
    .rtx_fec_valid    (rtx_fec_valid),
    .rtx_fec_sof      (rtx_fec_sof),
    .rtx_fec_data     (rtx_fec_data),
    .fec_lan_valid    (fec_lan_valid),
    .fec_lan_data     (fec_lan_data),
    .lan_fec_ready    (lan_fec_ready),
    .tx_in_flit       (u_tx.tx_in_flit),
    .lan_fec_data_mode(lan_fec_data_mode),
    .fec_rtx_valid    (fec_rtx_valid),
    .fec_rtx_flit     (fec_rtx_flit),
    .fec_rtx_beat     (fec_rtx_beat),
    .fec_rtx_resend   (fec_rtx_resend),
    .fec_rtx_end      (fec_rtx_end),
    .fec_rtx_drop     (fec_rtx_drop),
    .fec_rtx_uncorr   (fec_rtx_uncorr),
    .fec_rtx_corrected(fec_rtx_corrected),
    .rx_corr          (u_rx.rx_corr),
    .rx_wr_en         (u_rx.rx_wr_en),
    .rx_wr_ptr        (u_rx.rx_wr_ptr),
    .rx_rd_ptr        (u_rx.rx_rd_ptr)
);
