// Formal harness for single-symbol correction by one cd_fec codeword

`include "cd_fv_defs.svh"

module cd_fec_dec_fv #(
    parameter int HIGH = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic [239:0] message,
    input logic         inject,
    input logic [  4:0] error_pos,
    input logic [  7:0] error_value
);

  localparam int SYMBOLS = 32;

  // Wire order to symbol index. Codewords 4 to 7 have their parity before
  // their last data byte on the wire.
  function automatic int symbol_of(int wire_pos);
    if (HIGH == 0 || wire_pos < 29) return wire_pos;
    if (wire_pos == 31) return 29;
    return wire_pos + 1;
  endfunction

  logic [255:0] plain;
  logic [255:0] sent;
  logic [255:0] received;
  logic [255:0] fixed;
  logic [255:0] error_word;
  logic [ 39:0] enc_s1;
  logic [ 39:0] enc_s2;
  logic [ 39:0] rx_s1;
  logic [ 39:0] rx_s2;
  logic [ 39:0] sent_s1;
  logic [ 39:0] sent_s2;
  logic [ 39:0] err_s1;
  logic [ 39:0] err_s2;
  logic [  7:0] parity_p1;
  logic [  7:0] parity_p0;
  logic         dec_valid;
  logic         dec_fix;
  logic         dec_uncorr;
  logic [  4:0] dec_degree;
  logic [  7:0] dec_value;

  // Data in wire order, parity as zero
  always_comb begin
    plain = '0;
    for (int pos = 0; pos < SYMBOLS; pos++) begin
      if (symbol_of(pos) < 30) plain[8*pos+:8] = message[8*symbol_of(pos)+:8];
    end
  end

  assign enc_s1[7:0] = 8'd0;
  assign enc_s2[7:0] = 8'd0;
  assign rx_s1[7:0]  = 8'd0;
  assign rx_s2[7:0]  = 8'd0;
  assign sent_s1[7:0] = 8'd0;
  assign sent_s2[7:0] = 8'd0;
  assign err_s1[7:0] = 8'd0;
  assign err_s2[7:0] = 8'd0;

  // Encoder and receiver syndromes, beat by beat
  for (genvar beat = 0; beat < 4; beat++) begin : g_beat
    cd_fec_syn u_enc (
        .syn_first  (beat == 0),
        .syn_swap   (HIGH != 0 && beat == 3),
        .syn_in_s1  (enc_s1[8*beat+:8]),
        .syn_in_s2  (enc_s2[8*beat+:8]),
        .syn_symbols(plain[64*beat+:64]),
        .syn_out_s1 (enc_s1[8*beat+8+:8]),
        .syn_out_s2 (enc_s2[8*beat+8+:8])
    );

    cd_fec_syn u_rx (
        .syn_first  (beat == 0),
        .syn_swap   (HIGH != 0 && beat == 3),
        .syn_in_s1  (rx_s1[8*beat+:8]),
        .syn_in_s2  (rx_s2[8*beat+:8]),
        .syn_symbols(received[64*beat+:64]),
        .syn_out_s1 (rx_s1[8*beat+8+:8]),
        .syn_out_s2 (rx_s2[8*beat+8+:8])
    );

    cd_fec_syn u_sent (
        .syn_first  (beat == 0),
        .syn_swap   (HIGH != 0 && beat == 3),
        .syn_in_s1  (sent_s1[8*beat+:8]),
        .syn_in_s2  (sent_s2[8*beat+:8]),
        .syn_symbols(sent[64*beat+:64]),
        .syn_out_s1 (sent_s1[8*beat+8+:8]),
        .syn_out_s2 (sent_s2[8*beat+8+:8])
    );

    cd_fec_syn u_err (
        .syn_first  (beat == 0),
        .syn_swap   (HIGH != 0 && beat == 3),
        .syn_in_s1  (err_s1[8*beat+:8]),
        .syn_in_s2  (err_s2[8*beat+:8]),
        .syn_symbols(error_word[64*beat+:64]),
        .syn_out_s1 (err_s1[8*beat+8+:8]),
        .syn_out_s2 (err_s2[8*beat+8+:8])
    );

    cd_fec_fix u_fix (
        .fix_beat       (2'(beat)),
        .fix_high       (HIGH != 0),
        .fix_en         (dec_fix),
        .fix_degree     (dec_degree),
        .fix_value      (dec_value),
        .fix_in_symbols (received[64*beat+:64]),
        .fix_out_symbols(fixed[64*beat+:64])
    );
  end

  cd_fec_par u_par (
      .par_s1(enc_s1[39:32]),
      .par_s2(enc_s2[39:32]),
      .par_p1(parity_p1),
      .par_p0(parity_p0)
  );

  // Sent codeword and one symbol in error
  localparam int P1_POS = (HIGH != 0) ? 29 : 30;
  localparam int P0_POS = (HIGH != 0) ? 30 : 31;

  always_comb begin
    sent = plain;
    sent[8*P1_POS+:8] = parity_p1;
    sent[8*P0_POS+:8] = parity_p0;
    error_word = '0;
    if (inject) error_word[8*error_pos+:8] = error_value;
    received = sent ^ error_word;
  end

  cd_fec_dec u_dec (
      .lclk          (clk),
      .lrst_n        (rst_n),
      .dec_in_valid  (1'b1),
      .dec_in_s1     (rx_s1[39:32]),
      .dec_in_s2     (rx_s2[39:32]),
      .dec_out_valid (dec_valid),
      .dec_out_fix   (dec_fix),
      .dec_out_uncorr(dec_uncorr),
      .dec_out_degree(dec_degree),
      .dec_out_value (dec_value)
  );

`ifdef FORMAL
  logic fv_started = 1'b0;

  always_ff @(posedge clk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!rst_n);

  // One codeword held at the decoder input
  always_ff @(posedge clk) begin
    if (fv_started) begin
      assume (message == $past(message));
      assume (inject == $past(inject));
      assume (error_pos == $past(error_pos));
      assume (error_value == $past(error_value));
    end
  end
  always_comb assume (!inject || error_value != 8'd0);
`endif

  // The encoder gives a codeword (code tasks), and the syndromes of the
  // received word are those of the codeword plus those of the error (the
  // tasks of cd_fec_syn.sby, step by step). The fix tasks assume both,
  // because the solver does not find these cancellations across whole chains.
  `CD_FV_ASSERT(a_sent_syndrome, clk, rst_n, sent_s1[39:32] == 8'd0 && sent_s2[39:32] == 8'd0)
  `CD_FV_ASSERT(a_error_syndrome, clk, rst_n, rx_s1[39:32] == (sent_s1[39:32] ^ err_s1[39:32]) &&
                rx_s2[39:32] == (sent_s2[39:32] ^ err_s2[39:32]))

  `CD_FV_ASSERT(a_single_fixed, clk, rst_n, !dec_valid || fixed == sent)
  `CD_FV_ASSERT(a_single_flagged, clk, rst_n, !dec_valid || !inject || (dec_fix && !dec_uncorr))
  `CD_FV_ASSERT(a_clean_untouched, clk, rst_n, !dec_valid || inject || (!dec_fix && !dec_uncorr))

  // The example of the unit document, codeword 0 with a type byte of 0x01
  `CD_FV_ASSERT(a_example_parity, clk, rst_n,
                HIGH != 0 || message != 240'd1 || (parity_p1 == 8'h05 && parity_p0 == 8'hCA))

endmodule
