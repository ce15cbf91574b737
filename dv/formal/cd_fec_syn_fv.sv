// Formal harness for the linearity of one cd_fec syndrome step

`include "cd_fv_defs.svh"

// With POS = -1 the two steps differ in their running syndromes, otherwise in
// the symbol at POS. A chain of steps is linear for a single symbol error if
// every step is linear in these two cases, because the beats before the error
// differ in nothing and the beats after it only in the running syndromes.
module cd_fec_syn_fv #(
    parameter int POS = -1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        first,
    input logic        swap,
    input logic [ 7:0] base_s1,
    input logic [ 7:0] base_s2,
    input logic [63:0] base_symbols,
    input logic [ 7:0] delta_s1,
    input logic [ 7:0] delta_s2,
    input logic [ 7:0] delta_value
);

  logic [ 7:0] step_s1;
  logic [ 7:0] step_s2;
  logic [63:0] delta_symbols;
  logic [ 7:0] sum_s1;
  logic [ 7:0] sum_s2;
  logic [ 7:0] base_out_s1;
  logic [ 7:0] base_out_s2;
  logic [ 7:0] delta_out_s1;
  logic [ 7:0] delta_out_s2;

  always_comb begin
    step_s1 = (POS < 0) ? delta_s1 : 8'd0;
    step_s2 = (POS < 0) ? delta_s2 : 8'd0;
    delta_symbols = '0;
    if (POS >= 0) delta_symbols[8*POS+:8] = delta_value;
  end

  cd_fec_syn u_sum (
      .syn_first  (first),
      .syn_swap   (swap),
      .syn_in_s1  (base_s1 ^ step_s1),
      .syn_in_s2  (base_s2 ^ step_s2),
      .syn_symbols(base_symbols ^ delta_symbols),
      .syn_out_s1 (sum_s1),
      .syn_out_s2 (sum_s2)
  );

  cd_fec_syn u_base (
      .syn_first  (first),
      .syn_swap   (swap),
      .syn_in_s1  (base_s1),
      .syn_in_s2  (base_s2),
      .syn_symbols(base_symbols),
      .syn_out_s1 (base_out_s1),
      .syn_out_s2 (base_out_s2)
  );

  cd_fec_syn u_delta (
      .syn_first  (first),
      .syn_swap   (swap),
      .syn_in_s1  (step_s1),
      .syn_in_s2  (step_s2),
      .syn_symbols(delta_symbols),
      .syn_out_s1 (delta_out_s1),
      .syn_out_s2 (delta_out_s2)
  );

  `CD_FV_ASSERT(a_linear, clk, rst_n,
                sum_s1 == (base_out_s1 ^ delta_out_s1) && sum_s2 == (base_out_s2 ^ delta_out_s2))

endmodule
