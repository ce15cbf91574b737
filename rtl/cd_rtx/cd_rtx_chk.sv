// Assertions and covers for cd_rtx, bound into every instance

module cd_rtx_chk (
    input logic         lclk,
    input logic         lrst_n,
    input logic         pck_rtx_valid,
    input logic [511:0] pck_rtx_data,
    input logic [  1:0] pck_rtx_beat,
    input logic         rtx_pck_ready,
    input logic         rtx_upk_valid,
    input logic [  1:0] rtx_upk_beat,
    input logic         rtx_lan_valid,
    input logic [511:0] rtx_lan_data,
    input logic         lan_rtx_ready,
    input logic         trn_link_up,
    input logic         trn_link_init,
    input logic         rtx_trn_retrain,
    input logic         rtx_pwr_idle,
    input logic [  6:0] rtx_reg_evt,
    input logic         rtx_reg_fec_end,
    input logic         rtx_reg_fec_uncorr,
    input logic [  7:0] tx_acked,
    input logic [  7:0] tx_outstanding,
    input logic         tx_in_flit,
    input logic [  1:0] tx_beat,
    input logic [  1:0] tx_src,
    input logic         tx_pck_hole,
    input logic         tx_start_replay,
    input logic [  7:0] tx_replay_seq,
    input logic         tx_ram_wr_en,
    input logic [  7:0] tx_next_seq,
    input logic         rx_hdr_valid,
    input logic [  7:0] rx_hdr_ack,
    input logic         rx_dup,
    input logic         rx_shadow_good_v,
    input logic         rx_hdr_nak,
    input logic [  1:0] rtx_lan_width,
    input logic         tx_switch,
    input logic         tx_start,
    input logic         tx_width_ok,
    input logic [  4:0] tx_wgap_count,
    input logic         tx_lm_pend,
    input logic [  1:0] tx_replay_width,
    input logic [  1:0] tx_nf_width,
    input logic         rtx_trn_wlm_done,
    input logic         tx_ctrl_hold,
    input logic         tx_ctrl_now,
    input logic         tx_owed,
    input logic         rx_crc_bad_s2,
    input logic         rx_shadow_s1
);

  localparam logic [1:0] SRC_NEW = 2'd0;

  default clocking cb @(posedge lclk);
  endclocking

  default disable iff (!lrst_n);

  // Beats to cd_lan are held until taken
  a_lan_hold :
  assert property (rtx_lan_valid && !lan_rtx_ready && trn_link_up && !trn_link_init
                   |=> rtx_lan_valid && $stable(
      rtx_lan_data
  ));

  // cd_pck holds a beat until taken and never pauses inside a payload
  a_pck_hold :
  assert property (pck_rtx_valid && !rtx_pck_ready && !trn_link_init |=> pck_rtx_valid && $stable(
      pck_rtx_data
  ) && $stable(
      pck_rtx_beat
  ));

  a_pck_no_hole :
  assert property (!tx_pck_hole);

  a_pck_beat_order :
  assert property (pck_rtx_valid && rtx_pck_ready
                   |-> pck_rtx_beat == ((tx_in_flit && tx_src == SRC_NEW) ? tx_beat : 2'd0));

  // Payloads reach cd_upk as four beats on consecutive cycles
  a_upk_beats :
  assert property (rtx_upk_valid && rtx_upk_beat != 2'd3 && !trn_link_init
                   |=> rtx_upk_valid && rtx_upk_beat == $past(
      rtx_upk_beat
  ) + 2'd1);

  a_upk_first :
  assert property ($rose(rtx_upk_valid) |-> rtx_upk_beat == 2'd0);

  // Replay window and freeing
  a_window :
  assert property (tx_outstanding <= 8'd32);

  a_free_on_ack :
  assert property (tx_acked != $past(
      tx_acked
  ) && !$past(
      trn_link_init
  ) |-> $past(
      rx_hdr_valid
  ) && tx_acked == $past(
      rx_hdr_ack
  ));

  a_free_forward :
  assert property (tx_acked != $past(
      tx_acked
  ) && !$past(
      trn_link_init
  ) |-> 8'(tx_acked - $past(
      tx_acked
  )) <= $past(
      tx_outstanding
  ));

  a_ram_write_new :
  assert property (tx_ram_wr_en |-> tx_outstanding <= 8'd32);

  a_idle_empty :
  assert property (rtx_pwr_idle |-> tx_outstanding == 8'd0);

  a_retrain_pulse :
  assert property (rtx_trn_retrain |=> !rtx_trn_retrain);

  // Interesting cases
  c_back_to_back :
  cover property (rtx_lan_valid && lan_rtx_ready ##1 (!lan_rtx_ready) [* 0: 3]
                  ##1 rtx_lan_valid && lan_rtx_ready);
  c_window_full :
  cover property (tx_outstanding == 8'd32);
  c_replay_wrap :
  cover property (tx_start_replay && tx_replay_seq == 8'd0);
  c_replay_across_wrap :
  cover property (tx_start_replay && tx_next_seq < tx_replay_seq);
  c_nak_sent :
  cover property (rtx_reg_evt[3]);
  c_nak_received :
  cover property (rtx_reg_evt[4]);
  c_crc_error :
  cover property (rtx_reg_evt[2]);
  c_timeout :
  cover property (rtx_reg_evt[6]);
  c_retrain :
  cover property (rtx_trn_retrain);
  c_duplicate :
  cover property (rx_dup);
  c_nak_while_discarding :
  cover property (rx_shadow_good_v && rx_hdr_nak);
  c_pck_stall :
  cover property (pck_rtx_valid && !rtx_pck_ready && tx_in_flit);
  c_ctrl_held :
  cover property (tx_ctrl_hold && tx_owed && !tx_ctrl_now && !pck_rtx_valid);
  c_crc_error_shadow :
  cover property (rx_crc_bad_s2 && rx_shadow_s1);

  // An uncorrectable window that the FEC counters take is a CRC error too
  a_fec_uncorr_crc :
  assert property (rtx_reg_fec_end && rtx_reg_fec_uncorr |-> rtx_reg_evt[2]);
  c_fec_uncorr :
  cover property (rtx_reg_fec_end && rtx_reg_fec_uncorr);

  // Width change: the lane width moves only on an idle beat, never to x2
  a_width_on_idle :
  assert property (trn_link_up && $past(trn_link_up) && $changed(rtx_lan_width) |-> !rtx_lan_valid);
  a_width_legal :
  assert property (rtx_lan_width != 2'd3);

  // Only idle beats between a width LM flit and the switch, NAKs included
  a_idle_until_switch :
  assert property (tx_start |-> tx_width_ok);
  a_switch_gap :
  assert property (tx_switch |-> tx_wgap_count >= 5'd16);
  c_width_switch :
  cover property (tx_switch);
  c_width_replay_old :
  cover property (tx_start_replay && tx_lm_pend && tx_replay_width != tx_nf_width);
  c_width_done :
  cover property (rtx_trn_wlm_done);

endmodule

bind cd_rtx cd_rtx_chk u_chk (
    .lclk            (lclk),
    .lrst_n          (lrst_n),
    .pck_rtx_valid   (pck_rtx_valid),
    .pck_rtx_data    (pck_rtx_data),
    .pck_rtx_beat    (pck_rtx_beat),
    .rtx_pck_ready   (rtx_pck_ready),
    .rtx_upk_valid   (rtx_upk_valid),
    .rtx_upk_beat    (rtx_upk_beat),
    .rtx_lan_valid   (rtx_lan_valid),
    .rtx_lan_data    (rtx_lan_data),
    .lan_rtx_ready   (lan_rtx_ready),
    .trn_link_up     (trn_link_up),
    .trn_link_init   (trn_link_init),
    .rtx_trn_retrain (rtx_trn_retrain),
    .rtx_pwr_idle    (rtx_pwr_idle),
    .rtx_reg_evt     (rtx_reg_evt),
    .rtx_reg_fec_end (rtx_reg_fec_end),
    .rtx_reg_fec_uncorr(rtx_reg_fec_uncorr),
    .tx_acked        (u_tx.tx_acked),
    .tx_outstanding  (u_tx.tx_outstanding),
    .tx_in_flit      (u_tx.tx_in_flit),
    .tx_beat         (u_tx.tx_beat),
    .tx_src          (u_tx.tx_src),
    .tx_pck_hole     (u_tx.tx_pck_hole),
    .tx_start_replay (u_tx.tx_start_replay),
    .tx_replay_seq   (u_tx.tx_replay_seq),
    .tx_ram_wr_en    (u_tx.tx_ram_wr_en),
    .tx_next_seq     (u_tx.tx_next_seq),
    .rx_hdr_valid    (rx_hdr_valid),
    .rx_hdr_ack      (rx_hdr_ack),
    .rx_dup          (rx_dup),
    .rx_shadow_good_v(u_rx.rx_shadow_good_v),
    .rx_hdr_nak      (rx_hdr_nak),
    .rtx_lan_width   (rtx_lan_width),
    .tx_switch       (u_tx.tx_switch),
    .tx_start        (u_tx.tx_start),
    .tx_width_ok     (u_tx.tx_width_ok),
    .tx_wgap_count   (u_tx.tx_wgap_count),
    .tx_lm_pend      (u_tx.tx_lm_pend),
    .tx_replay_width (u_tx.tx_replay_width),
    .tx_nf_width     (u_tx.tx_nf_width),
    .rtx_trn_wlm_done(rtx_trn_wlm_done),
    .tx_ctrl_hold    (u_tx.tx_ctrl_hold),
    .tx_ctrl_now     (u_tx.tx_ctrl_now),
    .tx_owed         (u_tx.tx_owed),
    .rx_crc_bad_s2   (u_rx.rx_crc_bad_s2),
    .rx_shadow_s1    (u_rx.rx_shadow_s1)
);
