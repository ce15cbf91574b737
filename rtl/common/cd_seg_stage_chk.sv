// Assertions for cd_seg_stage

module cd_seg_stage_chk #(
    parameter integer KEY_W  = 8,
    parameter integer DESC_W = KEY_W + 15
) (
    input logic              lclk,
    input logic              lrst_n,
    input logic              stg_flush,
    input logic              stg_quiet,
    input logic              stg_gap,
    input logic              stg_room,
    input logic              stg_push,
    input logic              stg_desc_valid,
    input logic [DESC_W-1:0] stg_desc_data,
    input logic              stg_desc_ready,
    input logic              stg_data_rd_en,
    input logic [       6:0] stg_count,
    input logic              seg_open,
    input logic              seg_pend,
    input logic [       3:0] seg_beat,
    input logic              seg_change,
    input logic              seg_ends
);

  // Staging room
  a_push_room :
  assert property (@(posedge lclk) disable iff (!lrst_n) stg_push |-> stg_room && !stg_flush);
  a_count_range :
  assert property (@(posedge lclk) disable iff (!lrst_n) stg_count <= 7'd64);
  a_read_staged :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      stg_data_rd_en && !stg_flush |-> stg_count != 7'd0);

  // A closing beat always finds the descriptor queue open
  a_close_ready :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      stg_push && (seg_change || seg_ends) |-> stg_desc_ready);

  // Segment bounds
  a_pend_closed :
  assert property (@(posedge lclk) disable iff (!lrst_n) seg_pend |-> !seg_open);
  a_open_beats :
  assert property (@(posedge lclk) disable iff (!lrst_n) seg_open |-> seg_beat != 4'd0);

  // Quiet time
  // A quiet source closes the open segment at once, and a beat that came after
  // the quiet time never joins it
  a_quiet_close :
  assert property (@(posedge lclk) disable iff (!lrst_n || stg_flush)
      seg_open && stg_quiet && !stg_push |-> stg_desc_valid);
  a_quiet_closed :
  assert property (@(posedge lclk) disable iff (!lrst_n || stg_flush)
      seg_open && stg_quiet && !stg_push && stg_desc_ready |=> !seg_open);
  a_gap_new :
  assert property (@(posedge lclk) disable iff (!lrst_n || stg_flush)
      stg_push && stg_gap && seg_open |-> seg_change && stg_desc_valid);

  // Known values after reset
  a_known :
  assert property (@(posedge lclk) disable iff (!lrst_n) !$isunknown(
      {stg_room, stg_desc_valid, stg_count, seg_open, seg_pend}
  ));
  a_known_desc :
  assert property (@(posedge lclk) disable iff (!lrst_n) stg_desc_valid |-> !$isunknown(
      stg_desc_data
  ));

endmodule

bind cd_seg_stage cd_seg_stage_chk #(
    .KEY_W (KEY_W),
    .DESC_W(DESC_W)
) u_cd_seg_stage_chk (
    .lclk          (lclk),
    .lrst_n        (lrst_n),
    .stg_flush     (stg_flush),
    .stg_quiet     (stg_quiet),
    .stg_gap       (stg_gap),
    .stg_room      (stg_room),
    .stg_push      (stg_push),
    .stg_desc_valid(stg_desc_valid),
    .stg_desc_data (stg_desc_data),
    .stg_desc_ready(stg_desc_ready),
    .stg_data_rd_en(stg_data_rd_en),
    .stg_count     (stg_count),
    .seg_open      (seg_open),
    .seg_pend      (seg_pend),
    .seg_beat      (seg_beat),
    .seg_change    (seg_change),
    .seg_ends      (seg_ends)
);
