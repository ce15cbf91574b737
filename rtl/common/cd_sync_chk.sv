// Assertions for cd_sync

module cd_sync_chk #(
    parameter integer WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  // Two flops of delay
  a_delay :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 q == $past(d, 2));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(q));

endmodule

bind cd_sync cd_sync_chk #(
    .WIDTH(WIDTH)
) u_cd_sync_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (d),
    .q    (q)
);
