// Syndrome step of all eight codewords over one beat, combinational

module cd_fec_syn_beat (
    input  wire         syn_first,
    input  wire         syn_last,
    input  wire [ 63:0] syn_in_s1,
    input  wire [ 63:0] syn_in_s2,
    input  wire [511:0] syn_beat,
    output wire [ 63:0] syn_out_s1,
    output wire [ 63:0] syn_out_s2
);

  localparam integer CODEWORDS = 8;
  localparam integer BEAT_SYMBOLS = 8;

  // Codeword cw takes beat bytes cw, cw + 8, ..., cw + 56
  genvar cw;
  genvar sym;
  generate
    for (cw = 0; cw < CODEWORDS; cw = cw + 1) begin : g_cw
      wire [63:0] cw_symbols;

      for (sym = 0; sym < BEAT_SYMBOLS; sym = sym + 1) begin : g_sym
        assign cw_symbols[8*sym+:8] = syn_beat[64*sym+8*cw+:8];
      end

      cd_fec_syn u_syn (
          .syn_first  (syn_first),
          .syn_swap   (cw >= 4 && syn_last),
          .syn_in_s1  (syn_in_s1[8*cw+:8]),
          .syn_in_s2  (syn_in_s2[8*cw+:8]),
          .syn_symbols(cw_symbols),
          .syn_out_s1 (syn_out_s1[8*cw+:8]),
          .syn_out_s2 (syn_out_s2[8*cw+:8])
      );
    end
  endgenerate

endmodule
