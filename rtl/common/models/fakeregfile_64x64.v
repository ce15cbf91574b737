// Simulation model of the ASAP7 fakeregfile_64x64 macro

module fakeregfile_64x64 (
    output reg  [63:0] rdata_out,
    input  wire [ 5:0] raddr_in,
    input  wire        ren_in,
    input  wire [63:0] wdata_in,
    input  wire [ 5:0] waddr_in,
    input  wire        wen_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        wclk
);

  reg [63:0] macro_mem[0:63];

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
