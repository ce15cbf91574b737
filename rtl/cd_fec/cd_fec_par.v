// Parity of one codeword from the syndromes of its data with the parity taken
// as zero, combinational. The parity symbols p1 (degree 1) and p0 (degree 0)
// must cancel both syndromes: p1 = (S1 + S2) / (alpha + alpha^2) and
// p0 = S1 + p1 alpha.

module cd_fec_par (
    input  wire [7:0] par_s1,
    input  wire [7:0] par_s2,
    output wire [7:0] par_p1,
    output wire [7:0] par_p0
);

  `include "cd_fec_gf.vh"
  `include "cd_fec_table.vh"

  localparam [7:0] ALPHA = 8'h02;
  localparam [7:0] ALPHA_SUM = 8'h06;

  wire [7:0] par_scale;

  assign par_scale = cd_fec_inv(ALPHA_SUM);
  assign par_p1 = cd_fec_mul(par_s1 ^ par_s2, par_scale);
  assign par_p0 = par_s1 ^ cd_fec_mul(par_p1, ALPHA);

endmodule
