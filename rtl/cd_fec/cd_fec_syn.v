// Syndrome step of one codeword over one beat, combinational. The eight
// symbols of the beat are folded into the running S1 and S2 by Horner's rule,
// so every beat uses the same constant network.

module cd_fec_syn (
    input  wire        syn_first,
    input  wire        syn_swap,
    input  wire [ 7:0] syn_in_s1,
    input  wire [ 7:0] syn_in_s2,
    input  wire [63:0] syn_symbols,
    output wire [ 7:0] syn_out_s1,
    output wire [ 7:0] syn_out_s2
);

  `include "cd_fec_gf.vh"
  `include "cd_fec_table.vh"

  localparam integer BEAT_SYMBOLS = 8;
  localparam [7:0] LAST_POS = 8'd7;
  localparam [7:0] ALPHA_8 = 8'h1D;
  localparam [7:0] ALPHA_16 = 8'h4C;

  // Symbol order by degree
  // In beat 3 of codewords 4 to 7 the symbols at degrees 2, 1 and 0 are the
  // CRC byte after the two parity bytes, so we move it ahead of them.
  wire [63:0] syn_ordered;

  assign syn_ordered[39:0]  = syn_symbols[39:0];
  assign syn_ordered[47:40] = syn_swap ? syn_symbols[63:56] : syn_symbols[47:40];
  assign syn_ordered[55:48] = syn_swap ? syn_symbols[47:40] : syn_symbols[55:48];
  assign syn_ordered[63:56] = syn_swap ? syn_symbols[55:48] : syn_symbols[63:56];

  // Beat sums
  reg [7:0] syn_beat_s1;
  reg [7:0] syn_beat_s2;
  integer pos;
  reg [7:0] degree;

  always @* begin
    syn_beat_s1 = 8'd0;
    syn_beat_s2 = 8'd0;
    for (pos = 0; pos < BEAT_SYMBOLS; pos = pos + 1) begin
      degree = LAST_POS - pos[7:0];
      syn_beat_s1 = syn_beat_s1 ^
          cd_fec_mul(syn_ordered[8*pos+:8], cd_fec_exp(degree));
      syn_beat_s2 = syn_beat_s2 ^
          cd_fec_mul(syn_ordered[8*pos+:8], cd_fec_exp({degree[6:0], 1'b0}));
    end
  end

  // Horner step
  assign syn_out_s1 = syn_beat_s1 ^ (syn_first ? 8'd0 : cd_fec_mul(syn_in_s1, ALPHA_8));
  assign syn_out_s2 = syn_beat_s2 ^ (syn_first ? 8'd0 : cd_fec_mul(syn_in_s2, ALPHA_16));

endmodule
