// Reset check of a synthesized unit netlist from X
`timescale 1ns / 1ps

module tb_gate;

  localparam real LCLK_HALF = 1.0415;
  localparam real ACLK_HALF = 5.0;
  localparam integer SAMPLES = 4;

  reg     lclk = 1'b0;
  reg     aclk = 1'b0;
  reg     lrst_n = 1'b0;
  reg     arst_n = 1'b0;
  integer unknown_ports = 0;
  integer sample;

  always #(LCLK_HALF) lclk = ~lclk;
  always #(ACLK_HALF) aclk = ~aclk;

  // Port nets, tie-offs, the instance and check_outputs
  `include "gate_dut.vh"

  // Resets
  // The link domain is held in reset until the auxiliary domain is out, so
  // arst_n is released first.
  initial begin
    repeat (8) @(posedge aclk);
    #1 arst_n = 1'b1;
    repeat (4) @(posedge aclk);
    @(posedge lclk);
    #0.2 lrst_n = 1'b1;
    $display("reset released at %0t ps", $time);

    // Sample after the synchronizers have let go
    repeat (8) @(posedge aclk);
    for (sample = 0; sample < SAMPLES; sample = sample + 1) begin
      @(negedge aclk);
      check_outputs;
    end

    if (unknown_ports == 0) $display("PASS gate: every checked output known");
    else $display("FAIL gate: %0d unknown output samples", unknown_ports);
    $finish;
  end

  initial begin
    #20000;
    $display("FAIL gate: time-out");
    $finish;
  end

endmodule
