// Behaviour shared by the ASAP7 fakeregfile macro models

module cd_regfile_model #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 7
) (
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire [ADDR_W-1:0] raddr_in,
    input  wire              ren_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire              wen_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              rclk,
    input  wire              wclk
);

  reg [WIDTH-1:0] model_mem[0:DEPTH-1];

  // Write mask bits that are set select the bits written.
  always @(posedge wclk) begin
    if (wen_in) begin
      model_mem[waddr_in] <= (wdata_in & wmask_in) | (model_mem[waddr_in] & ~wmask_in);
    end
  end

`ifdef SYNTHESIS
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= model_mem[raddr_in];
    end
  end
`else
  // The macro promises read data only for the cycle after a read. With
  // +RAM_SCRAMBLE the model turns it into noise in every cycle without one.
  localparam integer NOISE_WORDS = (WIDTH + 31) / 32;
  localparam integer NOISE_W = 32 * NOISE_WORDS;

  reg               model_scramble;
  reg [NOISE_W-1:0] model_noise;
  integer           word;

  initial begin
    model_scramble = $test$plusargs("RAM_SCRAMBLE");
  end

  always @(posedge rclk) begin
    if (model_scramble) begin
      for (word = 0; word < NOISE_WORDS; word = word + 1) begin
        model_noise[32*word+:32] <= $random;
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= model_mem[raddr_in];
    end else if (model_scramble) begin
      rdata_out <= model_noise[WIDTH-1:0];
    end
  end

  generate
    if (NOISE_W > WIDTH) begin : g_spare
      wire model_noise_unused;
      assign model_noise_unused = ^model_noise[NOISE_W-1:WIDTH];
    end
  endgenerate
`endif

endmodule
