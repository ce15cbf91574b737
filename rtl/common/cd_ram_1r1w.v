// Simple dual-port RAM with one write and one registered read port. Read data
// is valid only in the cycle after rd_en, and a read of the address being
// written returns the old word. With CD_SYNTH_MACROS defined, arrays over
// 4,096 bits are tiled from ASAP7 fakeregfile macros, and smaller ones stay in
// flops unless MACRO is set.

module cd_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 512,
    parameter integer ADDR_W = 6,
    parameter integer MACRO  = 0
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef CD_SYNTH_MACROS
  localparam integer SYNTH_MACROS = 1;
`else
  localparam integer SYNTH_MACROS = 0;
`endif
  localparam integer MACRO_MIN_BITS = 4096;
  localparam integer USE_MACRO =
      (SYNTH_MACROS != 0 && (MACRO != 0 || DEPTH * WIDTH > MACRO_MIN_BITS)) ? 1 : 0;

  generate
    if (USE_MACRO == 0) begin : g_flops

      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_data;

`ifdef SYNTHESIS
      always @(posedge clk) begin
        if (wr_en) begin
          ram_mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          ram_rd_data <= ram_mem[rd_addr];
        end
      end
`else
      // The macros do not keep their read data, so with +RAM_SCRAMBLE the
      // model fills it with noise in every cycle without a read, to show up
      // any reader that still relies on it.
      localparam integer NOISE_W = ((WIDTH + 31) / 32) * 32 + 32;

      reg               ram_scramble;
      reg [NOISE_W-1:0] ram_noise;
      wire              ram_noise_unused;
      integer           noise_word;

      initial begin
        ram_scramble = $test$plusargs("RAM_SCRAMBLE");
      end

      always @(posedge clk) begin
        if (ram_scramble) begin
          for (noise_word = 0; noise_word < NOISE_W / 32; noise_word = noise_word + 1) begin
            ram_noise[noise_word*32+:32] <= $urandom;
          end
        end
      end

      always @(posedge clk) begin
        if (wr_en) begin
          ram_mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          ram_rd_data <= ram_mem[rd_addr];
        end else if (ram_scramble) begin
          ram_rd_data <= ram_noise[WIDTH-1:0];
        end
      end

      assign ram_noise_unused = ^ram_noise[NOISE_W-1:WIDTH];
`endif

      assign rd_data = ram_rd_data;

    end

`ifdef CD_SYNTH_MACROS
    if (USE_MACRO != 0) begin : g_macro

      cd_ram_1r1w_tiles #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tiles (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );

    end
`endif
  endgenerate

endmodule
