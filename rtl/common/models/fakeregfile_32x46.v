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

  // Read data holds while ren_in is low.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= macro_mem[raddr_in];
    end
  end

endmodule
