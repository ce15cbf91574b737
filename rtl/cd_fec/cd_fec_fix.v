// Correction of one codeword's eight symbols in one beat, combinational. The
// symbol whose degree matches the decoded error takes the error value.

module cd_fec_fix (
    input  wire [ 1:0] fix_beat,
    input  wire        fix_high,
    input  wire        fix_en,
    input  wire [ 4:0] fix_degree,
    input  wire [ 7:0] fix_value,
    input  wire [63:0] fix_in_symbols,
    output reg  [63:0] fix_out_symbols
);

  localparam integer BEAT_SYMBOLS = 8;
  localparam integer TOP_DEGREE = 31;
  localparam [1:0] LAST_BEAT = 2'd3;

  reg [4:0] fix_symbol_degree;
  integer   pos;

  // Degrees of one beat
  // In beat 3 of codewords 4 to 7 the last three symbols are the two parity
  // bytes (degrees 1 and 0) and then a CRC byte (degree 2).
  always @* begin
    for (pos = 0; pos < BEAT_SYMBOLS; pos = pos + 1) begin
      fix_symbol_degree = TOP_DEGREE[4:0] - {fix_beat, 3'd0} - pos[4:0];
      if (fix_high && fix_beat == LAST_BEAT && pos >= 5) begin
        fix_symbol_degree = (pos == 7) ? 5'd2 : (pos == 5) ? 5'd1 : 5'd0;
      end
      fix_out_symbols[8*pos+:8] = fix_in_symbols[8*pos+:8] ^
          ((fix_en && fix_symbol_degree == fix_degree) ? fix_value : 8'd0);
    end
  end

endmodule
