// Simulation model of the ASAP7 fakeregfile_64x64 macro

module fakeregfile_64x64 (
    output wire [63:0] rdata_out,
    input  wire [ 5:0] raddr_in,
    input  wire        ren_in,
    input  wire [63:0] wdata_in,
    input  wire [ 5:0] waddr_in,
    input  wire        wen_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        wclk
);

  cd_regfile_model #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_model (
      .rdata_out(rdata_out),
      .raddr_in (raddr_in),
      .ren_in   (ren_in),
      .wdata_in (wdata_in),
      .waddr_in (waddr_in),
      .wen_in   (wen_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .wclk     (wclk)
  );

endmodule
