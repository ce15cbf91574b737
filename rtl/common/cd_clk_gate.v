// Integrated clock gate

module cd_clk_gate (
    input  wire clk_in,
    input  wire en,
    input  wire test_en,
    output wire clk_out
);

`ifdef CD_SYNTH_MACROS

  // The library cell is placed by hand because the flow keeps ICG cells on its
  // don't-use list. A latch and AND left to the mapper are timed as a plain
  // latch that borrows its whole low phase, and the gating check then fails.
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_in),
      .ENA (en),
      .SE  (test_en),
      .GCLK(clk_out)
  );

`else

  reg gate_en_latch;

  // Enable latch, open while clk_in is low, so a change of en can never clip
  // a high phase
  always @(*) begin
    if (!clk_in) begin
      gate_en_latch = en | test_en;
    end
  end

  assign clk_out = clk_in & gate_en_latch;

`endif

endmodule
