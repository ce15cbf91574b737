// Single-error decoder of one codeword, three stages. From the syndromes we
// take the error locator X = S2/S1 = alpha^d and the value Y = S1^2/S2, both
// through the inverse table, then the degree d through the log table. A
// degree past the 32 symbols of the shortened code, or exactly one syndrome
// at zero, means more than one symbol is in error.

module cd_fec_dec (
    input  wire       lclk,
    input  wire       lrst_n,
    input  wire       dec_in_valid,
    input  wire [7:0] dec_in_s1,
    input  wire [7:0] dec_in_s2,
    output reg        dec_out_valid,
    output reg        dec_out_fix,
    output reg        dec_out_uncorr,
    output reg  [4:0] dec_out_degree,
    output reg  [7:0] dec_out_value
);

  `include "cd_fec_gf.vh"
  `include "cd_fec_table.vh"

  localparam [7:0] SYMBOLS = 8'd32;

  // Stage 1 inverses
  reg        dec_valid_s1;
  reg  [7:0] dec_s2_s1;
  reg  [7:0] dec_square_s1;
  reg  [7:0] dec_inv1_s1;
  reg  [7:0] dec_inv2_s1;
  reg        dec_zero1_s1;
  reg        dec_zero2_s1;

  // Stage 2 locator and value
  reg        dec_valid_s2;
  reg  [7:0] dec_locator_s2;
  reg  [7:0] dec_value_s2;
  reg        dec_zero1_s2;
  reg        dec_zero2_s2;

  wire [7:0] dec_log_s2;
  wire       dec_single_s2;
  wire       dec_in_range_s2;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      dec_valid_s1  <= 1'b0;
      dec_valid_s2  <= 1'b0;
      dec_out_valid <= 1'b0;
    end else begin
      dec_valid_s1  <= dec_in_valid;
      dec_valid_s2  <= dec_valid_s1;
      dec_out_valid <= dec_valid_s2;
    end
  end

  always @(posedge lclk) begin
    dec_s2_s1     <= dec_in_s2;
    dec_square_s1 <= cd_fec_mul(dec_in_s1, dec_in_s1);
    dec_inv1_s1   <= cd_fec_inv(dec_in_s1);
    dec_inv2_s1   <= cd_fec_inv(dec_in_s2);
    dec_zero1_s1  <= (dec_in_s1 == 8'd0);
    dec_zero2_s1  <= (dec_in_s2 == 8'd0);
  end

  always @(posedge lclk) begin
    dec_locator_s2 <= cd_fec_mul(dec_s2_s1, dec_inv1_s1);
    dec_value_s2   <= cd_fec_mul(dec_square_s1, dec_inv2_s1);
    dec_zero1_s2   <= dec_zero1_s1;
    dec_zero2_s2   <= dec_zero2_s1;
  end

  // Stage 3 degree and verdict
  assign dec_log_s2      = cd_fec_log(dec_locator_s2);
  assign dec_single_s2   = !dec_zero1_s2 && !dec_zero2_s2;
  assign dec_in_range_s2 = (dec_log_s2 < SYMBOLS);

  always @(posedge lclk) begin
    dec_out_fix    <= dec_single_s2 && dec_in_range_s2;
    dec_out_uncorr <= (dec_zero1_s2 != dec_zero2_s2) || (dec_single_s2 && !dec_in_range_s2);
    dec_out_degree <= dec_log_s2[4:0];
    dec_out_value  <= dec_value_s2;
  end

endmodule
