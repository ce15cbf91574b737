// Assertions for cd_pck

module cd_pck_chk #(
    parameter int NC = 5,
    parameter int BUF_SLOTS = 32
) (
    input logic              lclk,
    input logic              lrst_n,
    input logic              trn_link_up,
    input logic              trn_link_init,
    input logic [    NC-1:0] src_valid,
    input logic [    NC-1:0] src_ready,
    input logic [NC*512-1:0] src_data,
    input logic [  NC*3-1:0] src_cnt,
    input logic [    NC-1:0] src_last,
    input logic [  NC*7-1:0] src_len,
    input logic [    NC-1:0] next_valid,
    input logic [    NC-1:0] next_ready,
    input logic [  NC*3-1:0] next_cnt,
    input logic [  NC*7-1:0] next_len,
    input logic [ NC*10-1:0] largest,
    input logic              b_valid,
    input logic              b_ready,
    input logic              lm_valid,
    input logic              lm_ready,
    input logic [ NC*10-1:0] avail,
    input logic              use_valid,
    input logic [       2:0] use_class,
    input logic [       6:0] use_slots,
    input logic              use_q_valid,
    input logic [       2:0] use_q_class,
    input logic [       6:0] use_q_slots,
    input logic              rtx_valid,
    input logic [     511:0] rtx_data,
    input logic [       1:0] rtx_beat,
    input logic              rtx_ready,
    input logic              cur_active,
    input logic [       3:0] wr_cnt,
    input logic [       5:0] fill,
    input logic [       4:0] rd_ptr,
    input logic [       4:0] wr_ptr,
    input logic              wlm_valid,
    input logic              wlm_ready,
    input logic [     127:0] wlm_data,
    input logic              rtx_wlm,
    input logic              close_held,
    input logic              emit,
    input logic              emit_short_start,
    input logic              flit_active,
    input logic              flit_cut,
    input logic [       1:0] beat_idx,
    input logic [       3:0] beat_cnt
);

  default clocking cb @(posedge lclk);
  endclocking
  default disable iff (!lrst_n || trn_link_init);

  // Beats to cd_rtx
  a_rtx_hold :
  assert property (rtx_valid && !rtx_ready |=> rtx_valid && $stable(rtx_data) && $stable(rtx_beat));
  a_rtx_next_beat :
  assert property (rtx_valid && rtx_ready && rtx_beat != 2'd3 |=> rtx_valid && rtx_beat == $past(
      rtx_beat
  ) + 2'd1);
  a_rtx_first_beat :
  assert property (rtx_valid && rtx_ready && rtx_beat == 2'd3 |=> !rtx_valid || rtx_beat == 2'd0);
  a_slot15_zero :
  assert property (rtx_valid && rtx_beat == 2'd3 |-> rtx_data[511:384] == '0);
  a_rtx_known :
  assert property (rtx_valid |-> !$isunknown({rtx_data, rtx_beat}));

  // Sources
  a_one_ready :
  assert property ($onehot0(src_ready));
  a_link_down :
  assert property (!trn_link_up |-> src_ready == '0 && !b_ready && !lm_ready);
  a_b_lm_between :
  assert property (b_ready || lm_ready |-> !cur_active);
  a_use_fits :
  assert property (use_q_valid |-> {3'b0, use_q_slots} <= avail[use_q_class*10+:10] &&
                   use_q_slots != '0);
  a_use_next :
  assert property (use_valid |=> use_q_valid && use_q_class == $past(
      use_class
  ) && use_q_slots == $past(
      use_slots
  ));
  a_use_is_hdr :
  assert property (use_valid |-> src_valid[use_class] && src_ready[use_class]);
  a_wr_cnt :
  assert property (wr_cnt <= 4'd8);

  // A joining first beat comes only with the last beat of its own class and
  // is charged in the same cycle
  a_next_one :
  assert property ($onehot0(next_ready));
  a_next_join :
  assert property (next_ready != '0 |-> (next_ready & src_valid & src_ready & src_last & next_valid)
                   == next_ready && use_valid && next_ready[use_class]);
  a_next_use :
  assert property (next_ready != '0 |-> use_slots == next_len[use_class*7+:7]);
  c_join :
  cover property (next_ready != '0);
  c_join_full :
  cover property (next_ready != '0 && wr_cnt == 4'd8);

  for (genvar c = 0; c < NC; c++) begin : g_src
    a_src_hold :
    assert property (disable iff (!lrst_n || !trn_link_up)
        src_valid[c] && !src_ready[c] |=> src_valid[c] && $stable(
        src_data[c*512+:512]
    ) && $stable(
        src_cnt[c*3+:3]
    ) && $stable(
        src_last[c]
    ) && $stable(
        src_len[c*7+:7]
    ));
    a_src_cnt :
    assert property (src_valid[c] |-> src_cnt[c*3+:3] inside {[3'd1 : 3'd4]});
    a_src_len_max :
    assert property (src_valid[c] |-> {3'b0, src_len[c*7+:7]} <= largest[c*10+:10]);
    c_src_start :
    cover property (use_valid && use_class == c);
    a_next_cnt :
    assert property (next_valid[c] |-> next_cnt[c*3+:3] inside {[3'd1 : 3'd4]});
  end

  // Slot buffer
  a_fill_range :
  assert property (fill <= BUF_SLOTS);
  a_ptr_range :
  assert property (rd_ptr < BUF_SLOTS && wr_ptr < BUF_SLOTS);
  a_fill_ptr :
  assert property (((wr_ptr + BUF_SLOTS - rd_ptr) % BUF_SLOTS) == (fill % BUF_SLOTS));
  a_no_overflow :
  assert property (wr_cnt != '0 |-> fill + wr_cnt <= BUF_SLOTS);

  // Cases worth seeing
  c_partial_flit :
  cover property (rtx_valid && rtx_beat != 2'd3 && rtx_data[384+:8] == 8'h00);
  c_three_slots :
  cover property (wr_cnt == 4'd3 && !cur_active);
  c_back_to_back :
  cover property (rtx_valid && rtx_ready && rtx_beat == 2'd3 ##1 rtx_valid);
  c_cross_flit :
  cover property (cur_active && rtx_valid && rtx_ready && rtx_beat == 2'd3);
  c_backpressure :
  cover property (rtx_valid && !rtx_ready);

  // A short flit waits at most three cycles for a stream's next message
  a_hold_bound :
  assert property (close_held [* 3] |=> !close_held);
  c_hold :
  cover property (close_held ##1 !close_held && wr_cnt != '0);

  // Late fill: every beat takes what is buffered, and once one goes out short
  // the rest of the flit carries nothing
  logic short_start;

  always_ff @(posedge lclk or negedge lrst_n)
    if (!lrst_n) short_start <= 1'b0;
    else if (emit && beat_idx == 2'd0) short_start <= emit_short_start;

  a_beat_zero_above :
  assert property (emit && beat_cnt < 4'd4 |=> rtx_data >> (128 * $past(beat_cnt)) == '0);
  a_cut_empty :
  assert property (emit && flit_active && flit_cut |-> beat_cnt == 4'd0);
  c_late_fill :
  cover property (emit && flit_active && !flit_cut && short_start && beat_cnt != 4'd0);

  // Width LM: taken only into an empty packer, flagged on beat 0 of its own
  // flit, where it sits in slot 0
  a_wlm_empty :
  assert property (wlm_ready |-> fill == 0 && !rtx_valid && !cur_active);
  a_wlm_beat0 :
  assert property (rtx_wlm |-> rtx_valid && rtx_beat == 2'd0 && rtx_data[7:0] == 8'h08 &&
                   rtx_data[15:8] == 8'h02);
  a_wlm_stable :
  assert property (disable iff (!lrst_n || !trn_link_up || trn_link_init)
    wlm_valid && !wlm_ready |=> wlm_valid && $stable(
      wlm_data
  ));
  c_wlm_sent :
  cover property (rtx_wlm && rtx_ready);

endmodule

bind cd_pck cd_pck_chk u_cd_pck_chk (
    .lclk         (lclk),
    .lrst_n       (lrst_n),
    .trn_link_up  (trn_link_up),
    .trn_link_init(trn_link_init),
    .src_valid    (pck_src_valid),
    .src_ready    (pck_ready_s1),
    .src_data     (pck_src_data),
    .src_cnt      (pck_src_cnt),
    .src_last     (pck_src_last),
    .src_len      (pck_src_len),
    .next_valid   (pck_next_valid),
    .next_ready   (pck_next_ready_s1),
    .next_cnt     (pck_next_cnt),
    .next_len     (pck_next_len),
    .largest      (LARGEST_SLOTS),
    .b_valid      (axm_pck_b_valid),
    .b_ready      (pck_axm_b_ready),
    .lm_valid     (crd_pck_lm_valid),
    .lm_ready     (pck_crd_lm_ready),
    .avail        (crd_pck_avail),
    .use_valid    (pck_use_valid_s1),
    .use_class    (pck_use_class_s1),
    .use_slots    (pck_use_slots_s1),
    .use_q_valid  (pck_crd_use_valid),
    .use_q_class  (pck_crd_use_class),
    .use_q_slots  (pck_crd_use_slots),
    .rtx_valid    (pck_rtx_valid),
    .rtx_data     (pck_rtx_data),
    .rtx_beat     (pck_rtx_beat),
    .rtx_ready    (rtx_pck_ready),
    .cur_active   (pck_cur_active_s1),
    .wr_cnt       (pck_wr_cnt_s1),
    .fill         (u_flit.pck_buf_fill_s2),
    .rd_ptr       (u_flit.pck_buf_rd_ptr_s2),
    .wr_ptr       (u_flit.pck_buf_wr_ptr_s2),
    .wlm_valid    (trn_pck_wlm_valid),
    .wlm_ready    (pck_trn_wlm_ready),
    .wlm_data     (trn_pck_wlm_data),
    .rtx_wlm      (pck_rtx_wlm),
    .close_held   (u_flit.pck_close_wait && !u_flit.pck_flit_active_s3 && u_flit.pck_out_load &&
                   trn_link_up),
    .emit            (u_flit.pck_emit),
    .emit_short_start(!u_flit.pck_start_full),
    .flit_active     (u_flit.pck_flit_active_s3),
    .flit_cut        (u_flit.pck_flit_cut_s3),
    .beat_idx        (u_flit.pck_beat_idx),
    .beat_cnt        (u_flit.pck_beat_cnt)
);
