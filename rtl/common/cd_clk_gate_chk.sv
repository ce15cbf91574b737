// Assertions for cd_clk_gate

module cd_clk_gate_chk (
    input logic clk_in,
    input logic en,
    input logic test_en,
    input logic clk_out
);

  logic enable_at_edge;
  logic edge_seen = 1'b0;

  always @(posedge clk_in) begin
    enable_at_edge <= en | test_en;
    edge_seen      <= 1'b1;
  end

  // The output seen just before the falling edge must match the enable at
  // the rising edge, which also catches a latch that opens in the high phase.
  a_enable :
  assert property (@(negedge clk_in) edge_seen |-> clk_out == enable_at_edge);

endmodule

bind cd_clk_gate cd_clk_gate_chk u_cd_clk_gate_chk (
    .clk_in (clk_in),
    .en     (en),
    .test_en(test_en),
    .clk_out(clk_out)
);
