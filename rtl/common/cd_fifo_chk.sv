// Assertions for cd_fifo

module cd_fifo_chk #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer PTR_W = 2,
    parameter integer CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CNT_W-1:0] count,
    input logic [PTR_W-1:0] wr_ptr,
    input logic [PTR_W-1:0] rd_ptr
);

  // Flags and occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != DEPTH));
  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0));
  a_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ptr < DEPTH && rd_ptr < DEPTH);
  a_ptr_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((wr_ptr + DEPTH - rd_ptr) % DEPTH) == (count % DEPTH));

  // Count follows push and pop
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == $past(
      count
  ) + ($past(
      in_valid && in_ready
  ) ? 1 : 0) - ($past(
      out_valid && out_ready
  ) ? 1 : 0));

  // Head entry holds until popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // Known values after reset
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_ready, out_valid, count, wr_ptr, rd_ptr}
  ));
  a_known_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data));

endmodule

bind cd_fifo cd_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W),
    .CNT_W(CNT_W)
) u_cd_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .wr_ptr   (fifo_wr_ptr),
    .rd_ptr   (fifo_rd_ptr)
);
