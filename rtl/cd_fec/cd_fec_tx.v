// FEC encoder on the transmit beats. The syndromes of each codeword are
// accumulated over beats 0 to 2 as they pass, and on beat 3 the parity is
// solved from them and written over wire bytes 236 to 251. With FEC on the
// beats go through one register that moves with lan_fec_ready, as the cd_rtx
// pipeline does; with FEC off the register is bypassed. Like the cd_rtx
// pipeline it is emptied while the link is down.

module cd_fec_tx (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         cfg_fec_en,
    input  wire         trn_link_up,
    input  wire         rtx_fec_valid,
    input  wire         rtx_fec_sof,
    input  wire [511:0] rtx_fec_data,
    output wire         fec_rtx_ready,
    output wire         fec_lan_valid,
    output wire [511:0] fec_lan_data,
    input  wire         lan_fec_ready
);

  `include "cd_flit_defs.vh"

  localparam integer CODEWORDS = 8;
  localparam integer SYN_W = CODEWORDS * 8;
  localparam [1:0] LAST_BEAT = 2'd3;
  // Wire bytes 236 to 251 are bytes 44 to 59 of beat 3
  localparam integer PARITY_LSB = 44 * 8;
  localparam integer PARITY_W = 16 * 8;
  localparam [CD_BEAT_W-1:0] PARITY_MASK = {{(CD_BEAT_W - PARITY_W) {1'b0}}, {PARITY_W{1'b1}}} << PARITY_LSB;

  // Flit position
  reg                  tx_in_flit;
  reg  [          1:0] tx_beat;
  wire                 tx_take;
  wire                 tx_flit_beat;
  wire [          1:0] tx_beat_now;
  wire                 tx_last;

  // Syndromes and parity
  reg  [    SYN_W-1:0] tx_acc_s1;
  reg  [    SYN_W-1:0] tx_acc_s2;
  wire [    SYN_W-1:0] tx_next_s1;
  wire [    SYN_W-1:0] tx_next_s2;
  wire [CD_BEAT_W-1:0] tx_data_zeroed;
  wire [ PARITY_W-1:0] tx_parity;
  wire [CD_BEAT_W-1:0] tx_encoded;

  // Output register
  reg                  tx_valid_q;
  reg  [CD_BEAT_W-1:0] tx_data_q;

  assign tx_take       = lan_fec_ready;
  assign fec_rtx_ready = lan_fec_ready;

  // Flit beats
  assign tx_flit_beat  = rtx_fec_valid && (rtx_fec_sof || tx_in_flit);
  assign tx_beat_now   = rtx_fec_sof ? 2'd0 : tx_beat;
  assign tx_last       = tx_flit_beat && (tx_beat_now == LAST_BEAT);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_in_flit <= 1'b0;
      tx_beat    <= 2'd0;
    end else if (!trn_link_up) begin
      tx_in_flit <= 1'b0;
    end else if (tx_take && tx_flit_beat) begin
      tx_in_flit <= (tx_beat_now != LAST_BEAT);
      tx_beat    <= tx_beat_now + 2'd1;
    end else if (tx_take) begin
      // An idle beat inside a flit ends a flit that cd_rtx cut short
      tx_in_flit <= 1'b0;
    end
  end

  // Parity bytes count as zero
  assign tx_data_zeroed = tx_last ? (rtx_fec_data & ~PARITY_MASK) : rtx_fec_data;

  // Syndromes
  cd_fec_syn_beat u_syn (
      .syn_first (tx_beat_now == 2'd0),
      .syn_last  (tx_beat_now == LAST_BEAT),
      .syn_in_s1 (tx_acc_s1),
      .syn_in_s2 (tx_acc_s2),
      .syn_beat  (tx_data_zeroed),
      .syn_out_s1(tx_next_s1),
      .syn_out_s2(tx_next_s2)
  );

  // Parity per codeword
  genvar cw;
  generate
    for (cw = 0; cw < CODEWORDS; cw = cw + 1) begin : g_cw
      // Parity to bytes 236 + ((cw - 4) mod 8) and 8 bytes on
      wire [7:0] cw_p1;
      wire [7:0] cw_p0;

      cd_fec_par u_par (
          .par_s1(tx_next_s1[8*cw+:8]),
          .par_s2(tx_next_s2[8*cw+:8]),
          .par_p1(cw_p1),
          .par_p0(cw_p0)
      );

      assign tx_parity[8*((cw+4)%8)+:8]   = cw_p1;
      assign tx_parity[8*((cw+4)%8+8)+:8] = cw_p0;
    end
  endgenerate

  always @(posedge lclk) begin
    if (tx_take && tx_flit_beat) begin
      tx_acc_s1 <= tx_next_s1;
      tx_acc_s2 <= tx_next_s2;
    end
  end

  assign tx_encoded = tx_last ?
      {rtx_fec_data[CD_BEAT_W-1:PARITY_LSB+PARITY_W], tx_parity, rtx_fec_data[PARITY_LSB-1:0]} :
      rtx_fec_data;

  // Output stage
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_valid_q <= 1'b0;
      tx_data_q  <= {CD_BEAT_W{1'b0}};
    end else if (!trn_link_up) begin
      tx_valid_q <= 1'b0;
    end else if (tx_take) begin
      tx_valid_q <= rtx_fec_valid;
      tx_data_q  <= tx_encoded;
    end
  end

  assign fec_lan_valid = cfg_fec_en ? tx_valid_q : rtx_fec_valid;
  assign fec_lan_data  = cfg_fec_en ? tx_data_q : rtx_fec_data;

endmodule
