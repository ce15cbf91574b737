// FEC receiver. We frame the descrambled beats and pass every beat on at
// once, while the syndromes of each window are accumulated beside it. A
// window with a non-zero syndrome is dropped on that fast path and sent again
// from a hold buffer once the eight decoders have its corrections, followed
// by every beat behind it, until an idle beat finds the hold buffer empty and
// the fast path takes over again. When data mode ends, the windows that
// arrived whole still drain through the decoders and the hold buffer, and
// only a window cut short is dropped.

module cd_fec_rx (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         cfg_fec_en,
    input  wire         lan_fec_valid,
    input  wire [511:0] lan_fec_data,
    input  wire         lan_fec_data_mode,
    output wire         fec_rtx_valid,
    output wire [511:0] fec_rtx_data,
    output wire         fec_rtx_flit,
    output wire [  1:0] fec_rtx_beat,
    output wire         fec_rtx_resend,
    output wire         fec_rtx_end,
    output wire         fec_rtx_drop,
    output wire         fec_rtx_uncorr,
    output wire [  3:0] fec_rtx_corrected
);

  `include "cd_flit_defs.vh"

  localparam integer CODEWORDS = 8;
  localparam integer SYN_W = CODEWORDS * 8;
  localparam [1:0] LAST_BEAT = 2'd3;
  localparam integer HOLD_DEPTH = 16;
  localparam integer HOLD_ADDR_W = 4;
  localparam integer TAGS = 8;
  localparam integer TAG_W = 3;
  // The correction path keeps four idle beats of every run, because cd_rtx
  // needs them to end a discard and to rearm its NAK.
  localparam [2:0] IDLE_KEEP = 3'd4;
  localparam integer DEG_W = 5;
  localparam integer DEGREES_W = CODEWORDS * DEG_W;
  localparam integer MARK_W = 1 + 2 + TAG_W;

  // Framer
  reg                     rx_open;
  reg     [          1:0] rx_beat;
  reg     [    TAG_W-1:0] rx_tag;
  wire                    rx_take;
  wire                    rx_type_zero;
  wire                    rx_hdr_two;
  wire                    rx_start;
  wire                    rx_flit;
  wire                    rx_idle;
  wire    [          1:0] rx_beat_now;
  wire    [    TAG_W-1:0] rx_tag_now;

  // Syndromes
  reg     [    SYN_W-1:0] rx_acc_s1;
  reg     [    SYN_W-1:0] rx_acc_s2;
  wire    [    SYN_W-1:0] rx_next_s1;
  wire    [    SYN_W-1:0] rx_next_s2;
  reg                     rx_syn_done;
  reg     [    TAG_W-1:0] rx_syn_tag;
  reg     [HOLD_ADDR_W:0] rx_syn_base;
  reg     [HOLD_ADDR_W:0] rx_win_base;
  wire                    rx_syn_bad;

  // Decoders
  wire    [CODEWORDS-1:0] rx_dec_valid;
  wire    [CODEWORDS-1:0] rx_dec_fix;
  wire    [CODEWORDS-1:0] rx_dec_uncorr;
  wire    [DEGREES_W-1:0] rx_dec_degree;
  wire    [    SYN_W-1:0] rx_dec_value;
  wire                    rx_dec_done;
  reg     [    TAG_W-1:0] rx_dec_tag_s1;
  reg     [    TAG_W-1:0] rx_dec_tag_s2;
  reg     [    TAG_W-1:0] rx_dec_tag_s3;
  reg     [          3:0] rx_dec_count;
  integer                 count_idx;

  // Corrections per window tag
  reg     [     TAGS-1:0] rx_info_valid;
  reg     [CODEWORDS-1:0] rx_info_fix      [      0:TAGS-1];
  reg     [DEGREES_W-1:0] rx_info_degree   [      0:TAGS-1];
  reg     [    SYN_W-1:0] rx_info_value    [      0:TAGS-1];
  reg                     rx_info_uncorr   [      0:TAGS-1];
  reg     [          3:0] rx_info_count    [      0:TAGS-1];

  // Hold buffer
  reg                     rx_corr;
  reg     [HOLD_ADDR_W:0] rx_wr_ptr;
  reg     [HOLD_ADDR_W:0] rx_rd_ptr;
  reg     [   MARK_W-1:0] rx_mark          [0:HOLD_DEPTH-1];
  reg     [          2:0] rx_idle_kept;
  wire                    rx_hold_empty;
  wire    [   MARK_W-1:0] rx_head;
  wire                    rx_head_flit;
  wire    [    TAG_W-1:0] rx_head_tag;
  wire                    rx_to_corr;
  wire                    rx_to_fast;
  wire                    rx_fast;
  wire                    rx_drop_idle;
  wire                    rx_wr_en;
  wire                    rx_rd_en;
  wire    [CD_BEAT_W-1:0] rx_rd_data;

  // Read stage
  reg                     rx_rd_valid;
  reg                     rx_rd_flit;
  reg     [          1:0] rx_rd_beat;
  reg     [    TAG_W-1:0] rx_rd_tag;
  wire    [CD_BEAT_W-1:0] rx_fixed;
  wire                    rx_rd_fix_en;

  // Output
  reg                     rx_out_valid;
  reg     [CD_BEAT_W-1:0] rx_out_data;
  reg                     rx_out_flit;
  reg     [          1:0] rx_out_beat;
  reg                     rx_out_resend;
  reg     [    TAG_W-1:0] rx_out_tag;
  reg                     rx_out_type_zero;
  reg                     rx_end;
  reg                     rx_drop;
  reg                     rx_uncorr;
  reg     [          3:0] rx_corrected;
  wire                    rx_flush;
  wire                    rx_cut;
  wire                    rx_out_last;
  wire                    rx_end_next;

  assign rx_flush = !lan_fec_data_mode;
  assign rx_take  = lan_fec_valid && lan_fec_data_mode;

  // Framing
  // With FEC on, a beat whose type byte was cleared by a bit error still
  // starts a window when the rest of the header has two set bits or more.
  function two_or_more;
    input [55:0] bits;
    reg any;
    reg two;
    integer bit_idx;
    begin
      any = 1'b0;
      two = 1'b0;
      for (bit_idx = 0; bit_idx < 56; bit_idx = bit_idx + 1) begin
        two = two | (any & bits[bit_idx]);
        any = any | bits[bit_idx];
      end
      two_or_more = two;
    end
  endfunction

  assign rx_type_zero = (lan_fec_data[7:0] == 8'd0);
  assign rx_hdr_two   = two_or_more(lan_fec_data[63:8]);
  assign rx_start     = rx_take && !rx_open && (!rx_type_zero || (cfg_fec_en && rx_hdr_two));
  assign rx_flit      = rx_start || (rx_take && rx_open);
  assign rx_idle      = rx_take && !rx_flit;
  assign rx_beat_now  = rx_start ? 2'd0 : rx_beat;
  assign rx_tag_now   = rx_start ? rx_tag + 1'b1 : rx_tag;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_open <= 1'b0;
      rx_beat <= 2'd0;
      rx_tag  <= {TAG_W{1'b0}};
    end else if (rx_flush) begin
      rx_open <= 1'b0;
      rx_beat <= 2'd0;
    end else if (rx_flit) begin
      rx_open <= (rx_beat_now != LAST_BEAT);
      rx_beat <= rx_beat_now + 2'd1;
      rx_tag  <= rx_tag_now;
    end
  end

  // Syndromes
  cd_fec_syn_beat u_syn (
      .syn_first (rx_beat_now == 2'd0),
      .syn_last  (rx_beat_now == LAST_BEAT),
      .syn_in_s1 (rx_acc_s1),
      .syn_in_s2 (rx_acc_s2),
      .syn_beat  (lan_fec_data),
      .syn_out_s1(rx_next_s1),
      .syn_out_s2(rx_next_s2)
  );

  always @(posedge lclk) begin
    // Zero syndromes with FEC off, so a window taken then decodes as clean
    // even when a drain from FEC on is still using the correction path
    if (rx_flit) begin
      rx_acc_s1 <= cfg_fec_en ? rx_next_s1 : {SYN_W{1'b0}};
      rx_acc_s2 <= cfg_fec_en ? rx_next_s2 : {SYN_W{1'b0}};
    end
    if (rx_start) begin
      rx_win_base <= rx_wr_ptr;
    end
    if (rx_flit && rx_beat_now == LAST_BEAT) begin
      rx_syn_tag  <= rx_tag_now;
      rx_syn_base <= rx_win_base;
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_syn_done <= 1'b0;
    end else begin
      rx_syn_done <= !rx_flush && rx_flit && rx_beat_now == LAST_BEAT;
    end
  end

  assign rx_syn_bad = |{rx_acc_s1, rx_acc_s2};

  // Decoders
  genvar cw;
  genvar sym;
  generate
    for (cw = 0; cw < CODEWORDS; cw = cw + 1) begin : g_dec
      cd_fec_dec u_dec (
          .lclk          (lclk),
          .lrst_n        (lrst_n),
          .dec_in_valid  (rx_syn_done),
          .dec_in_s1     (rx_acc_s1[8*cw+:8]),
          .dec_in_s2     (rx_acc_s2[8*cw+:8]),
          .dec_out_valid (rx_dec_valid[cw]),
          .dec_out_fix   (rx_dec_fix[cw]),
          .dec_out_uncorr(rx_dec_uncorr[cw]),
          .dec_out_degree(rx_dec_degree[DEG_W*cw+:DEG_W]),
          .dec_out_value (rx_dec_value[8*cw+:8])
      );
    end
  endgenerate

  always @(posedge lclk) begin
    rx_dec_tag_s1 <= rx_syn_tag;
    rx_dec_tag_s2 <= rx_dec_tag_s1;
    rx_dec_tag_s3 <= rx_dec_tag_s2;
  end

  assign rx_dec_done = &rx_dec_valid;

  always @* begin
    rx_dec_count = 4'd0;
    for (count_idx = 0; count_idx < CODEWORDS; count_idx = count_idx + 1) begin
      rx_dec_count = rx_dec_count + {3'd0, rx_dec_fix[count_idx]};
    end
  end

  // Corrections, kept until the tag comes round again
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_info_valid <= {TAGS{1'b0}};
    end else begin
      if (rx_start) begin
        rx_info_valid[rx_tag_now] <= 1'b0;
      end
      if (rx_dec_done) begin
        rx_info_valid[rx_dec_tag_s3] <= 1'b1;
      end
    end
  end

  always @(posedge lclk) begin
    if (rx_dec_done) begin
      rx_info_fix[rx_dec_tag_s3]    <= rx_dec_fix;
      rx_info_degree[rx_dec_tag_s3] <= rx_dec_degree;
      rx_info_value[rx_dec_tag_s3]  <= rx_dec_value;
      rx_info_uncorr[rx_dec_tag_s3] <= |rx_dec_uncorr;
      rx_info_count[rx_dec_tag_s3]  <= (|rx_dec_uncorr) ? 4'd0 : rx_dec_count;
    end
  end

  // Path choice
  assign rx_hold_empty = (rx_rd_ptr == rx_wr_ptr);
  assign rx_head = rx_mark[rx_rd_ptr[HOLD_ADDR_W-1:0]];
  assign rx_head_flit = rx_head[MARK_W-1];
  assign rx_head_tag = rx_head[TAG_W-1:0];
  assign rx_to_corr = !rx_corr && rx_syn_done && rx_syn_bad;
  assign rx_to_fast = rx_corr && (rx_idle || rx_flush) && rx_hold_empty && !rx_rd_valid;
  assign rx_fast = (!rx_corr && !rx_to_corr) || rx_to_fast;
  assign rx_drop_idle = rx_corr && rx_idle && !rx_to_fast && (rx_idle_kept == IDLE_KEEP);
  assign rx_wr_en = rx_take && !rx_drop_idle;
  assign rx_rd_en = rx_corr && !rx_hold_empty && (!rx_head_flit || rx_info_valid[rx_head_tag]);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_corr      <= 1'b0;
      rx_wr_ptr    <= {(HOLD_ADDR_W + 1) {1'b0}};
      rx_rd_ptr    <= {(HOLD_ADDR_W + 1) {1'b0}};
      rx_idle_kept <= 3'd0;
    end else begin
      if (rx_to_corr) begin
        rx_corr <= 1'b1;
      end else if (rx_to_fast) begin
        rx_corr <= 1'b0;
      end

      // A window cut by the end of data mode leaves the buffer
      if (rx_flush && rx_open) begin
        rx_wr_ptr <= rx_win_base;
      end else if (rx_wr_en) begin
        rx_wr_ptr <= rx_wr_ptr + 1'b1;
      end

      if (rx_to_corr) begin
        rx_rd_ptr <= rx_syn_base;
      end else if (rx_rd_en) begin
        rx_rd_ptr <= rx_rd_ptr + 1'b1;
      end

      if (rx_flit || rx_flush) begin
        rx_idle_kept <= 3'd0;
      end else if (rx_idle && rx_wr_en && rx_idle_kept != IDLE_KEEP) begin
        rx_idle_kept <= rx_idle_kept + 3'd1;
      end
    end
  end

  always @(posedge lclk) begin
    if (rx_wr_en) begin
      rx_mark[rx_wr_ptr[HOLD_ADDR_W-1:0]] <= {rx_flit, rx_beat_now, rx_tag_now};
    end
  end

  cd_ram_1r1w #(
      .DEPTH (HOLD_DEPTH),
      .WIDTH (CD_BEAT_W),
      .ADDR_W(HOLD_ADDR_W)
  ) u_hold (
      .clk    (lclk),
      .wr_en  (rx_wr_en),
      .wr_addr(rx_wr_ptr[HOLD_ADDR_W-1:0]),
      .wr_data(lan_fec_data),
      .rd_en  (rx_rd_en),
      .rd_addr(rx_rd_ptr[HOLD_ADDR_W-1:0]),
      .rd_data(rx_rd_data)
  );

  // Read stage and correction
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_rd_valid <= 1'b0;
    end else begin
      rx_rd_valid <= rx_rd_en;
    end
  end

  always @(posedge lclk) begin
    if (rx_rd_en) begin
      rx_rd_flit <= rx_head_flit;
      rx_rd_beat <= rx_head[MARK_W-2:TAG_W];
      rx_rd_tag  <= rx_head_tag;
    end
  end

  assign rx_rd_fix_en = rx_rd_flit && !rx_info_uncorr[rx_rd_tag];

  generate
    for (cw = 0; cw < CODEWORDS; cw = cw + 1) begin : g_fix
      wire [63:0] cw_in_symbols;
      wire [63:0] cw_out_symbols;

      for (sym = 0; sym < 8; sym = sym + 1) begin : g_sym
        assign cw_in_symbols[8*sym+:8]  = rx_rd_data[64*sym+8*cw+:8];
        assign rx_fixed[64*sym+8*cw+:8] = cw_out_symbols[8*sym+:8];
      end

      cd_fec_fix u_fix (
          .fix_beat       (rx_rd_beat),
          .fix_high       (cw >= 4),
          .fix_en         (rx_rd_fix_en && rx_info_fix[rx_rd_tag][cw]),
          .fix_degree     (rx_info_degree[rx_rd_tag][DEG_W*cw+:DEG_W]),
          .fix_value      (rx_info_value[rx_rd_tag][8*cw+:8]),
          .fix_in_symbols (cw_in_symbols),
          .fix_out_symbols(cw_out_symbols)
      );
    end
  endgenerate

  // Output beat
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_out_valid  <= 1'b0;
      rx_out_flit   <= 1'b0;
      rx_out_beat   <= 2'd0;
      rx_out_resend <= 1'b0;
    end else if (rx_rd_valid) begin
      rx_out_valid  <= 1'b1;
      rx_out_flit   <= rx_rd_flit;
      rx_out_beat   <= rx_rd_beat;
      rx_out_resend <= 1'b1;
    end else if (rx_flush) begin
      rx_out_valid  <= 1'b0;
      rx_out_flit   <= 1'b0;
      rx_out_resend <= 1'b0;
    end else begin
      rx_out_valid  <= rx_fast && rx_take;
      rx_out_flit   <= rx_fast && rx_flit;
      rx_out_beat   <= rx_beat_now;
      rx_out_resend <= 1'b0;
    end
  end

  always @(posedge lclk) begin
    if (rx_rd_valid) begin
      rx_out_data <= rx_fixed;
      rx_out_tag  <= rx_rd_tag;
    end else begin
      rx_out_data <= lan_fec_data;
      rx_out_tag  <= rx_tag_now;
    end
  end

  // Verdict one cycle after beat 3
  assign rx_out_last = rx_out_valid && rx_out_flit && rx_out_beat == LAST_BEAT;
  // Only a window on the fast path can have beats out when data mode ends
  // before its beat 3 has arrived. On the correction path its beats are still
  // held and leave the buffer unsent.
  assign rx_cut      = rx_flush && rx_open && !rx_corr;
  assign rx_end_next = rx_out_last || rx_cut;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_out_type_zero <= 1'b0;
      rx_end           <= 1'b0;
      rx_drop          <= 1'b0;
      rx_uncorr        <= 1'b0;
      rx_corrected     <= 4'd0;
    end else begin
      if (rx_out_valid && rx_out_flit && rx_out_beat == 2'd0) begin
        rx_out_type_zero <= (rx_out_data[7:0] == 8'd0);
      end

      rx_end <= rx_end_next;
      if (!rx_end_next) begin
        rx_drop      <= 1'b0;
        rx_uncorr    <= 1'b0;
        rx_corrected <= 4'd0;
      end else if (rx_cut) begin
        rx_drop      <= 1'b1;
        rx_uncorr    <= 1'b0;
        rx_corrected <= 4'd0;
      end else if (rx_out_resend) begin
        rx_drop      <= rx_out_type_zero && !rx_info_uncorr[rx_out_tag];
        rx_uncorr    <= rx_info_uncorr[rx_out_tag];
        rx_corrected <= rx_info_count[rx_out_tag];
      end else begin
        rx_drop      <= rx_syn_bad || rx_out_type_zero;
        rx_uncorr    <= 1'b0;
        rx_corrected <= 4'd0;
      end
    end
  end

  assign fec_rtx_valid     = rx_out_valid;
  assign fec_rtx_data      = rx_out_data;
  assign fec_rtx_flit      = rx_out_flit;
  assign fec_rtx_beat      = rx_out_beat;
  assign fec_rtx_resend    = rx_out_resend;
  assign fec_rtx_end       = rx_end;
  assign fec_rtx_drop      = rx_drop;
  assign fec_rtx_uncorr    = rx_uncorr;
  assign fec_rtx_corrected = rx_corrected;

endmodule
