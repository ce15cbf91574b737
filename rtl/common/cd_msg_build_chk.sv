// Assertions for cd_msg_build

module cd_msg_build_chk (
    input logic         lclk,
    input logic         lrst_n,
    input logic         bld_flush,
    input logic         out_valid,
    input logic [511:0] out_data,
    input logic [  2:0] out_cnt,
    input logic         out_last,
    input logic [  6:0] out_len,
    input logic         out_ready,
    input logic         next_valid,
    input logic [  2:0] next_cnt,
    input logic         next_last,
    input logic [  6:0] next_len,
    input logic         next_ready,
    input logic [  3:0] q_count,
    input logic [  3:0] q_avail,
    input logic [  1:0] q_pushes,
    input logic         q_pop0,
    input logic         q_pop1,
    input logic         emt_valid_s1,
    input logic         emt_push0
);

  default clocking cb @(posedge lclk);
  endclocking
  default disable iff (!lrst_n || bld_flush);

  // Queue bounds
  a_queue_room :
  assert property (q_count + {2'd0, q_pushes} <= 4'd8);
  a_pop_queued :
  assert property (q_pop1 |-> q_count >= 4'd2);
  a_avail :
  assert property (q_avail <= q_count);
  a_pop_avail :
  assert property (q_pop0 |-> q_avail >= (q_pop1 ? 4'd2 : 4'd1));

  // Beats: dense, held while waiting, and no gap inside a message
  a_dense :
  assert property (out_valid && !out_last |-> out_cnt == 3'd4);
  a_cnt :
  assert property (out_valid |-> out_cnt inside {[3'd1 : 3'd4]} && out_len != 7'd0);
  a_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(
      {out_data, out_cnt, out_last, out_len}
  ));
  a_no_gap :
  assert property ((q_pop0 && !q_pop1 && !out_last) || (q_pop1 && !next_last) |=> out_valid);
  a_next_after_last :
  assert property (next_valid |-> out_valid && out_last && next_cnt inside {[3'd1 : 3'd4]} &&
                   (next_last || next_cnt == 3'd4));
  a_next_ready :
  assert property (q_pop1 |-> next_valid && next_ready);

  // Narrow outputs are known after reset, valid or not
  a_known :
  assert property (disable iff (!lrst_n) !$isunknown(
      {out_valid, out_cnt, out_last, out_len, next_valid, next_cnt, next_last, next_len}
  ));

  // Cases worth seeing
  c_two_pops :
  cover property (q_pop1);
  c_held_group :
  cover property (emt_valid_s1 && !emt_push0);

endmodule

bind cd_msg_build cd_msg_build_chk u_cd_msg_build_chk (
    .lclk        (lclk),
    .lrst_n      (lrst_n),
    .bld_flush   (bld_flush),
    .out_valid   (out_valid),
    .out_data    (out_data),
    .out_cnt     (out_cnt),
    .out_last    (out_last),
    .out_len     (out_len),
    .out_ready   (out_ready),
    .next_valid  (next_valid),
    .next_cnt    (next_cnt),
    .next_last   (next_last),
    .next_len    (next_len),
    .next_ready  (next_ready),
    .q_count     (q_count),
    .q_avail     (q_avail),
    .q_pushes    (q_pushes),
    .q_pop0      (q_pop0),
    .q_pop1      (q_pop1),
    .emt_valid_s1(emt_valid_s1),
    .emt_push0   (emt_push0)
);
