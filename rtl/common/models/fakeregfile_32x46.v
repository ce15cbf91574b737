// Simulation model of the ASAP7 fakeregfile_32x46 macro

module fakeregfile_32x46 (
    output reg  [45:0] rdata_out,
    input  wire [ 4:0] raddr_in,
    input  wire        ren_in,
    input  wire [45:0] wdata_in,
    input  wire [ 4:0] waddr_in,
    input  wire        wen_in,
    input  wire [45:0] wmask_in,
    input  wire        rclk,
    input  wire        wclk
);

  reg [45:0] macro_mem[0:31];

  // Write mask bits that are set select the bits written.
  always @(posedge wclk) begin
    if (wen_in) begin
      macro_mem[waddr_in] <= (wdata_in & wmask_in) | (macro_mem[waddr_in] & ~wmask_in);
    end
  end

`ifdef SYNTHESIS
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= macro_mem[raddr_in];
    end
  end
`else
  // The macro promises read data only for the cycle after a read. With
  // +RAM_SCRAMBLE the model turns it into noise in every cycle without one.
  reg          macro_scramble;
  reg   [63:0] macro_noise;
  wire         macro_noise_unused;

  initial begin
    macro_scramble = $test$plusargs("RAM_SCRAMBLE");
  end

  always @(posedge rclk) begin
    if (macro_scramble) begin
      macro_noise <= {$random, $random};
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= macro_mem[raddr_in];
    end else if (macro_scramble) begin
      rdata_out <= macro_noise[45:0];
    end
  end

  assign macro_noise_unused = ^macro_noise[63:46];
`endif

endmodule
