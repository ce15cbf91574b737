// Assertions for cd_rst_sync

module cd_rst_sync_chk (
    input logic clk,
    input logic rst_in_n,
    input logic rst_out_n
);

  // Assertion follows the input without a clock
  a_assert_async :
  assert property (@(posedge clk) !rst_in_n |-> !rst_out_n);

  // Release comes two edges after the input rises
  a_release :
  assert property (@(posedge clk) $rose(rst_out_n) |-> $past(rst_in_n, 1) && $past(rst_in_n, 2));

  a_known :
  assert property (@(posedge clk) rst_in_n |-> !$isunknown(rst_out_n));

endmodule

bind cd_rst_sync cd_rst_sync_chk u_cd_rst_sync_chk (
    .clk      (clk),
    .rst_in_n (rst_in_n),
    .rst_out_n(rst_out_n)
);
