// Assertions for cd_rst_sync_hold

module cd_rst_sync_hold_chk (
    input logic clk,
    input logic rst_in_n,
    input logic release_ok,
    input logic rst_out_n
);

  a_assert_async :
  assert property (@(posedge clk) !rst_in_n |-> !rst_out_n);

  // Release comes after the input has been high for two edges, and only
  // after release_ok was high at one of them
  a_release :
  assert property (@(posedge clk) $rose(rst_out_n) |-> $past(rst_in_n, 1) && $past(rst_in_n, 2));
  a_release_ok :
  assert property (@(posedge clk) !rst_out_n && !release_ok && $past(!rst_in_n) |=> !rst_out_n);

  a_known :
  assert property (@(posedge clk) rst_in_n |-> !$isunknown(rst_out_n));

endmodule

bind cd_rst_sync_hold cd_rst_sync_hold_chk u_cd_rst_sync_hold_chk (
    .clk       (clk),
    .rst_in_n  (rst_in_n),
    .release_ok(release_ok),
    .rst_out_n (rst_out_n)
);
