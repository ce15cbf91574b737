// Integrated clock gate model

module cd_clk_gate (
    input  wire clk_in,
    input  wire en,
    input  wire test_en,
    output wire clk_out
);

  reg gate_en_latch;

  // The enable latch is open while clk_in is low, so a change of en can never
  // clip a high phase. Synthesis maps this pair onto the library ICG cell.
  always @(*) begin
    if (!clk_in) begin
      gate_en_latch = en | test_en;
    end
  end

  assign clk_out = clk_in & gate_en_latch;

endmodule
