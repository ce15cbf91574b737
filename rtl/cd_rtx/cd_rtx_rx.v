// Retry receiver. A framer starts a flit at a beat with a non-zero type byte
// and takes four beats, or after a CRC error drops beats until four in a row
// have a zero type byte. The CRC is checked in two stages while payload beats
// are staged in a four-row buffer, and the flit is judged in the cycle after
// its last CRC stage. Accepted data flits then stream to cd_upk on four
// consecutive cycles, and every good header goes to cd_crd and the transmitter.
// While discarding we keep framing and checking, so the ACK and NAK of a good
// control flit still reach the transmitter when both directions NAK at once.
// With FEC on the beats and their windows come from cd_fec_rx instead, and
// its verdict drops a window or turns it into a CRC error.

module cd_rtx_rx (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         lan_rtx_valid,
    input  wire [511:0] lan_rtx_data,
    input  wire         lan_rtx_data_mode,
    input  wire         trn_fec_on,
    input  wire         fec_rtx_valid,
    input  wire [511:0] fec_rtx_data,
    input  wire         fec_rtx_flit,
    input  wire [  1:0] fec_rtx_beat,
    input  wire         fec_rtx_end,
    input  wire         fec_rtx_drop,
    input  wire         fec_rtx_uncorr,
    input  wire [  3:0] fec_rtx_corrected,
    input  wire         trn_link_up,
    input  wire         trn_link_init,
    input  wire [  7:0] cfg_retrain_thresh,
    output wire         rtx_upk_valid,
    output wire [511:0] rtx_upk_data,
    output wire [  1:0] rtx_upk_beat,
    output wire         rtx_crd_hdr_valid,
    output wire [ 39:0] rtx_crd_credits,
    output wire [  4:0] rtx_crd_starved,
    output wire         rtx_crd_reclaim,
    output wire [  7:0] rx_cum_ack,
    output wire         rx_hdr_valid,
    output wire [  7:0] rx_hdr_ack,
    output wire         rx_hdr_nak,
    output reg          rx_dup,
    output reg          rx_nak_req,
    output reg          rx_burst_end,
    output wire         rx_flit_start,
    output reg          rx_retrain,
    output reg          rx_evt_accept,
    output reg          rx_evt_crc_err,
    output reg          rx_evt_fec_end,
    output reg          rx_evt_fec_uncorr,
    output reg  [  3:0] rx_evt_fec_corrected
);

  `include "cd_flit_defs.vh"

  // Framer states
  localparam [1:0] FRAME_HUNT = 2'd0;
  localparam [1:0] FRAME_FLIT = 2'd1;
  localparam [1:0] FRAME_DISCARD = 2'd2;

  localparam [2:0] RESYNC_BEATS = CD_RESYNC_IDLE_BEATS[2:0];
  localparam integer LAST_BEAT_IDX = CD_FLIT_BEATS - 1;
  localparam [1:0] LAST_BEAT = LAST_BEAT_IDX[1:0];
  localparam integer HDR_W = 64;
  localparam integer CRC_W = 32;
  localparam integer PARITY_LSB = 44 * 8;
  localparam integer PARITY_W = 16 * 8;
  localparam [CD_BEAT_W-1:0] PARITY_MASK = {{(CD_BEAT_W - PARITY_W) {1'b0}}, {PARITY_W{1'b1}}} << PARITY_LSB;

  // Beat source
  wire                  fec_beat_last;
  wire [ CD_BEAT_W-1:0] fec_data_clean;
  wire                  rx_in_valid;
  wire [ CD_BEAT_W-1:0] rx_in_data;
  wire                  rx_in_mark;
  wire                  rx_cut;
  wire                  rx_fec_drop;
  wire                  rx_fec_bad;

  // Framer
  reg  [           1:0] rx_state;
  reg  [           1:0] rx_beat;
  reg  [           2:0] rx_zero_run;
  reg                   rx_after_flit;
  reg                   rx_shadow;
  wire                  rx_type_zero;
  wire                  rx_run_restart;
  wire [           2:0] rx_zero_run_base;
  wire [           2:0] rx_zero_run_next;
  reg  [           2:0] rx_idle_run;
  wire                  rx_idle_run_done;
  wire                  rx_abort;
  wire [           1:0] rx_state_eff;
  wire                  rx_start;
  wire                  rx_take;
  wire [           1:0] rx_take_beat;
  wire                  rx_take_shadow;

  // Staging and header
  reg  [CD_BEAT_W-1:64] rx_prev_beat;
  reg  [     HDR_W-1:0] rx_hdr;
  reg                   rx_pay3_pending;
  reg                   rx_half0_ok;
  reg                   rx_wr_en;
  reg  [           1:0] rx_wr_row;
  reg  [ CD_BEAT_W-1:0] rx_wr_data;
  wire                  rx_rd_en;
  wire [           1:0] rx_rd_row;
  wire [ CD_BEAT_W-1:0] rx_rd_data;

  // CRC and verdict
  reg                   rx_valid_s1;
  reg  [           1:0] rx_beat_s1;
  reg                   rx_shadow_s1;
  reg  [     CRC_W-1:0] rx_field_s1;
  wire                  rx_crc_valid_s2;
  wire [     CRC_W-1:0] rx_crc_s2;
  wire                  rx_half_ok_s2;
  wire                  rx_last_s2;
  wire                  rx_window_s2;
  wire                  rx_judge_s2;
  wire                  rx_shadow_good_s2;
  wire                  rx_crc_bad_s2;
  wire                  rx_good_s2;
  wire [           1:0] rx_kind_s2;
  wire [           7:0] rx_seq_diff_s2;
  wire                  rx_accept_s2;
  wire                  rx_dup_s2;
  wire                  rx_gap_s2;
  wire                  rx_fec_framed;

  // Sequence state
  reg  [           7:0] rx_expected;
  reg  [           7:0] rx_ack;
  reg                   rx_nak_sent;
  reg  [           7:0] rx_error_streak;
  wire                  rx_error_retrain;
  reg                   rx_stopped;
  wire                  rx_live;

  // Verdict stage
  reg                   rx_good_v;
  reg                   rx_bad_v;
  reg                   rx_shadow_good_v;
  reg  [     HDR_W-1:0] rx_hdr_v;

  // Delivery
  reg                   rx_out_valid;
  reg  [           1:0] rx_out_beat;

  // Beats from cd_lan, or with FEC on from cd_fec with the parity zeroed
  assign fec_beat_last = fec_rtx_flit && (fec_rtx_beat == LAST_BEAT);
  assign fec_data_clean = fec_beat_last ? (fec_rtx_data & ~PARITY_MASK) : fec_rtx_data;
  assign rx_in_valid = trn_fec_on ? fec_rtx_valid : lan_rtx_valid;
  assign rx_in_data = trn_fec_on ? fec_data_clean : lan_rtx_data;

  // Window verdicts of cd_fec. A window cut by the end of data mode is still
  // open here when its drop arrives.
  assign rx_fec_drop = trn_fec_on && fec_rtx_end && fec_rtx_drop;
  assign rx_fec_bad = trn_fec_on && fec_rtx_end && fec_rtx_uncorr;
  assign rx_cut = (rx_state == FRAME_FLIT) && (trn_fec_on ? rx_fec_drop : !lan_rtx_data_mode);

  // Framing. With FEC on a window starts only where cd_fec starts one, and
  // its first beat counts as non-zero even when its type byte reads zero.
  assign rx_type_zero = (rx_in_data[7:0] == 8'd0) &&
      !(trn_fec_on && fec_rtx_flit && (fec_rtx_beat == 2'd0));
  assign rx_in_mark = trn_fec_on ? (fec_rtx_flit && (fec_rtx_beat == 2'd0)) : !rx_type_zero;

  // The resync run after a CRC error counts only beats that follow the failed
  // flit. Its own trailing beats can have a zero type byte (every beat of a
  // control flit after the first does), and counting them would end the
  // discard one idle beat after the flit, so a near back-to-back run of
  // damaged flits would be judged more than once.
  assign rx_run_restart = rx_crc_bad_s2;
  assign rx_zero_run_base = rx_run_restart ? 3'd0 : rx_zero_run;
  assign rx_zero_run_next = !rx_type_zero ? 3'd0 :
      (rx_zero_run_base == RESYNC_BEATS) ? rx_zero_run_base : rx_zero_run_base + 3'd1;

  // A bad verdict arrives two beats after the flit, so a flit started since
  // then is finished as a shadow flit and the framer hunts from the resync run.
  // Shadow flits are framed as usual but only their header can be used.
  assign rx_abort = rx_bad_v;
  assign rx_state_eff = (rx_abort && (rx_state == FRAME_HUNT)) ? FRAME_DISCARD : rx_state;
  assign rx_start = rx_live && (rx_state_eff != FRAME_FLIT) && rx_in_mark;
  assign rx_take = rx_start || (rx_live && (rx_state_eff == FRAME_FLIT));

  // Once our own error run has asked for a retrain we frame nothing more until
  // the link goes down, so CD_CRC_ERRS stops at the flit that ended the run.
  // A flit started in the cycle of that verdict is cut and never judged.
  assign rx_live = rx_in_valid && trn_link_up && !rx_stopped && !rx_cut;
  assign rx_take_beat = rx_start ? 2'd0 : rx_beat;
  assign rx_take_shadow = rx_start ? (rx_state_eff == FRAME_DISCARD) : (rx_shadow || rx_abort);
  assign rx_flit_start = rx_start && !rx_take_shadow;

  // The NAK rearm counts idle beats only, outside every framed window. The
  // trailing beats of a good control flit or of a sparse data flit have a zero
  // type byte too, and counting them would rearm one idle beat after the flit,
  // so the next gap flit of the same error run would draw a second NAK.
  assign rx_idle_run_done = rx_in_valid && !rx_take && (rx_idle_run == RESYNC_BEATS - 3'd1);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_state      <= FRAME_HUNT;
      rx_beat       <= 2'd0;
      rx_zero_run   <= 3'd0;
      rx_idle_run   <= 3'd0;
      rx_after_flit <= 1'b0;
      rx_burst_end  <= 1'b0;
      rx_shadow     <= 1'b0;
    end else if (!trn_link_up || trn_link_init) begin
      rx_state      <= FRAME_HUNT;
      rx_beat       <= 2'd0;
      rx_zero_run   <= 3'd0;
      rx_idle_run   <= 3'd0;
      rx_after_flit <= 1'b0;
      rx_burst_end  <= 1'b0;
      rx_shadow     <= 1'b0;
    end else begin
      rx_burst_end <= rx_in_valid && rx_after_flit && rx_type_zero &&
          (rx_state_eff == FRAME_HUNT);
      if (rx_cut) begin
        // The open window is dropped without a verdict
        rx_state <= (rx_shadow || rx_abort) ? FRAME_DISCARD : FRAME_HUNT;
        rx_beat  <= 2'd0;
      end else if (rx_in_valid) begin
        rx_zero_run   <= rx_zero_run_next;
        if (rx_take) begin
          rx_idle_run <= 3'd0;
        end else if (rx_idle_run != RESYNC_BEATS) begin
          rx_idle_run <= rx_idle_run + 3'd1;
        end
        rx_after_flit <= rx_take && (rx_take_beat == LAST_BEAT);
        if (rx_take) begin
          rx_shadow <= rx_take_shadow;
        end
        case (rx_state_eff)
          FRAME_HUNT: begin
            if (rx_start) begin
              rx_state <= FRAME_FLIT;
              rx_beat  <= 2'd1;
            end
          end
          FRAME_FLIT: begin
            rx_beat <= rx_beat + 2'd1;
            if (rx_beat == LAST_BEAT) begin
              rx_state <= rx_take_shadow ? FRAME_DISCARD : FRAME_HUNT;
            end
          end
          default: begin
            // A zero run cannot end inside a flit, whose first beat is
            // never zero, so a shadow flit never overlaps the resync.
            if (rx_zero_run_next == RESYNC_BEATS) begin
              rx_state <= FRAME_HUNT;
            end else if (rx_start) begin
              rx_state <= FRAME_FLIT;
              rx_beat  <= 2'd1;
            end else begin
              rx_state <= FRAME_DISCARD;
            end
          end
        endcase
      end else if (rx_abort) begin
        if (rx_state == FRAME_FLIT) begin
          rx_shadow <= 1'b1;
        end else begin
          rx_state <= FRAME_DISCARD;
        end
      end
      if (!rx_in_valid && rx_run_restart) begin
        rx_zero_run <= 3'd0;
      end
    end
  end

  // Header and payload staging. Payload beat b is complete with wire beat
  // b+1, and the last one is written in the cycle after the flit.
  always @(posedge lclk) begin
    if (rx_take) begin
      rx_prev_beat <= rx_in_data[CD_BEAT_W-1:64];
      if (rx_take_beat == 2'd0) begin
        rx_hdr <= rx_in_data[HDR_W-1:0];
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_wr_en        <= 1'b0;
      rx_pay3_pending <= 1'b0;
    end else begin
      rx_wr_en        <= (rx_take && (rx_take_beat != 2'd0)) || rx_pay3_pending;
      rx_pay3_pending <= rx_take && (rx_take_beat == LAST_BEAT);
    end
  end

  always @(posedge lclk) begin
    if (rx_pay3_pending) begin
      rx_wr_row  <= 2'd3;
      rx_wr_data <= {128'd0, rx_prev_beat[479:96]};
    end else begin
      rx_wr_row <= rx_take_beat - 2'd1;
      case (rx_take_beat)
        2'd1: rx_wr_data <= {rx_in_data[63:0], rx_prev_beat[511:64]};
        2'd2: rx_wr_data <= {rx_in_data[95:0], rx_prev_beat[479:64]};
        default: rx_wr_data <= {rx_in_data[95:0], rx_prev_beat[511:96]};
      endcase
    end
  end

  cd_ram_1r1w #(
      .DEPTH (CD_FLIT_BEATS),
      .WIDTH (CD_BEAT_W),
      .ADDR_W(CD_BEAT_IDX_W)
  ) u_stage_ram (
      .clk    (lclk),
      .wr_en  (rx_wr_en),
      .wr_addr(rx_wr_row),
      .wr_data(rx_wr_data),
      .rd_en  (rx_rd_en),
      .rd_addr(rx_rd_row),
      .rd_data(rx_rd_data)
  );

  // CRC
  cd_rtx_crc u_crc (
      .clk          (lclk),
      .rst_n        (lrst_n),
      .crc_en       (1'b1),
      .crc_in_valid (rx_take),
      .crc_in_second(rx_take_beat[0]),
      .crc_in_chain (rx_take_beat[1]),
      .crc_in_data  (rx_in_data),
      .crc_out_valid(rx_crc_valid_s2),
      .crc_out_value(rx_crc_s2)
  );

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_valid_s1 <= 1'b0;
    end else begin
      rx_valid_s1 <= rx_take;
    end
  end

  always @(posedge lclk) begin
    rx_beat_s1   <= rx_take_beat;
    rx_shadow_s1 <= rx_take_shadow;
    rx_field_s1  <= rx_in_data[CD_BEAT_W-1-:CRC_W];
  end

  // An uncorrectable FEC window fails like a CRC error
  assign rx_half_ok_s2 = rx_crc_valid_s2 && (rx_crc_s2 == rx_field_s1) && !rx_fec_bad;

  always @(posedge lclk) begin
    if (rx_valid_s1 && (rx_beat_s1 == 2'd1)) begin
      rx_half0_ok <= rx_half_ok_s2;
    end
  end

  // Verdict on the last beat's second CRC stage, which is also the cycle of
  // the cd_fec verdict. A window that cd_fec drops is never judged.
  assign rx_last_s2 = rx_valid_s1 && (rx_beat_s1 == LAST_BEAT) && trn_link_up && !trn_link_init;
  assign rx_window_s2 = rx_last_s2 && !rx_fec_drop;
  assign rx_judge_s2 = rx_window_s2 && !rx_shadow_s1;
  assign rx_good_s2 = rx_judge_s2 && rx_half0_ok && rx_half_ok_s2;
  assign rx_kind_s2 = rx_hdr[CD_TYPE_KIND_LSB+:CD_TYPE_KIND_W];
  assign rx_seq_diff_s2 = rx_hdr[15:8] - rx_expected;
  assign rx_accept_s2 = rx_good_s2 && (rx_kind_s2 == CD_KIND_DATA) && (rx_seq_diff_s2 == 8'd0);
  assign rx_dup_s2 = rx_good_s2 && (rx_kind_s2 == CD_KIND_DATA) && rx_seq_diff_s2[7];
  assign rx_gap_s2 = rx_good_s2 && (rx_kind_s2 == CD_KIND_DATA) && !rx_seq_diff_s2[7] &&
      (rx_seq_diff_s2 != 8'd0);
  assign rx_error_retrain = rx_judge_s2 && !rx_good_s2 && (cfg_retrain_thresh != 8'd0) &&
      (rx_error_streak >= cfg_retrain_thresh - 8'd1);

  // A shadow flit counts only as a good control flit. A misframed window fails
  // the second field, which continues the CRC of the first half.
  assign rx_shadow_good_s2 = rx_window_s2 && rx_shadow_s1 && rx_half0_ok && rx_half_ok_s2 &&
      ((rx_kind_s2 == CD_KIND_CTRL) || (rx_kind_s2 == CD_KIND_NAK));

  // Every framed flit counts towards CD_CRC_ERRS, shadow flits included
  assign rx_crc_bad_s2 = rx_window_s2 && !(rx_half0_ok && rx_half_ok_s2);

  // The FEC counters take the windows whose last beat we framed, dropped idle
  // windows included, so they stop with CD_CRC_ERRS after our own error run,
  // at a cut and when the link goes down while cd_fec still drains.
  assign rx_fec_framed = trn_fec_on && fec_rtx_end && rx_last_s2;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_expected      <= CD_SEQ_INIT;
      rx_ack           <= CD_ACK_INIT;
      rx_nak_sent      <= 1'b0;
      rx_error_streak  <= 8'd0;
      rx_good_v        <= 1'b0;
      rx_bad_v         <= 1'b0;
      rx_shadow_good_v <= 1'b0;
      rx_dup           <= 1'b0;
      rx_nak_req       <= 1'b0;
      rx_retrain       <= 1'b0;
      rx_stopped       <= 1'b0;
      rx_evt_accept    <= 1'b0;
      rx_evt_crc_err   <= 1'b0;
      rx_evt_fec_end   <= 1'b0;
      rx_evt_fec_uncorr <= 1'b0;
    end else if (trn_link_init) begin
      rx_expected      <= CD_SEQ_INIT;
      rx_ack           <= CD_ACK_INIT;
      rx_nak_sent      <= 1'b0;
      rx_error_streak  <= 8'd0;
      rx_good_v        <= 1'b0;
      rx_bad_v         <= 1'b0;
      rx_shadow_good_v <= 1'b0;
      rx_dup           <= 1'b0;
      rx_nak_req       <= 1'b0;
      rx_retrain       <= 1'b0;
      rx_stopped       <= 1'b0;
      rx_evt_accept    <= 1'b0;
      rx_evt_crc_err   <= 1'b0;
      rx_evt_fec_end   <= 1'b0;
      rx_evt_fec_uncorr <= 1'b0;
    end else begin
      rx_good_v        <= rx_good_s2;
      rx_bad_v         <= rx_judge_s2 && !rx_good_s2;
      rx_shadow_good_v <= rx_shadow_good_s2;
      rx_dup           <= rx_dup_s2;
      rx_nak_req       <= (rx_judge_s2 && !rx_good_s2 || rx_gap_s2) && !rx_nak_sent;
      rx_retrain       <= rx_error_retrain;
      if (!trn_link_up) begin
        rx_stopped <= 1'b0;
      end else if (rx_error_retrain) begin
        rx_stopped <= 1'b1;
      end
      rx_evt_accept    <= rx_accept_s2;
      rx_evt_crc_err   <= rx_crc_bad_s2;
      rx_evt_fec_end   <= rx_fec_framed;
      rx_evt_fec_uncorr <= rx_fec_framed && fec_rtx_uncorr;

      if (rx_accept_s2) begin
        rx_expected <= rx_expected + 8'd1;
        rx_ack      <= rx_expected;
      end

      // One NAK per error run, rearmed by the expected flit, a retrain or a
      // completed idle run. Without the idle-run rearm a lost NAK leaves every
      // later replay garbled at a stale width with nothing to restart it.
      if (!trn_link_up || rx_accept_s2 || rx_idle_run_done) begin
        rx_nak_sent <= 1'b0;
      end else if (rx_judge_s2 && !rx_good_s2 || rx_gap_s2) begin
        rx_nak_sent <= 1'b1;
      end

      // Every retrain clears the run, whoever asked for it
      if (!trn_link_up || rx_good_s2 || rx_error_retrain) begin
        rx_error_streak <= 8'd0;
      end else if (rx_judge_s2) begin
        rx_error_streak <= rx_error_streak + 8'd1;
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_evt_fec_corrected <= 4'd0;
    end else if (rx_fec_framed) begin
      rx_evt_fec_corrected <= fec_rtx_corrected;
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_hdr_v <= {HDR_W{1'b0}};
    end else if (rx_good_s2 || rx_shadow_good_s2) begin
      rx_hdr_v <= rx_hdr;
    end
  end

  // Delivery to cd_upk, row 0 read ahead of the verdict
  assign rx_rd_en  = rx_judge_s2 || (rx_out_valid && (rx_out_beat != LAST_BEAT));
  assign rx_rd_row = rx_judge_s2 ? 2'd0 : rx_out_beat + 2'd1;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_out_valid <= 1'b0;
      rx_out_beat  <= 2'd0;
    end else if (trn_link_init) begin
      rx_out_valid <= 1'b0;
      rx_out_beat  <= 2'd0;
    end else if (rx_accept_s2) begin
      rx_out_valid <= 1'b1;
      rx_out_beat  <= 2'd0;
    end else if (rx_out_valid) begin
      rx_out_beat <= rx_out_beat + 2'd1;
      if (rx_out_beat == LAST_BEAT) begin
        rx_out_valid <= 1'b0;
      end
    end
  end

  assign rtx_upk_valid     = rx_out_valid;
  assign rtx_upk_data      = rx_rd_data;
  assign rtx_upk_beat      = rx_out_beat;

  // Header to cd_crd and the transmitter
  assign rtx_crd_hdr_valid = rx_good_v || rx_shadow_good_v;
  assign rtx_crd_credits   = rx_hdr_v[63:24];
  assign rtx_crd_starved   = rx_hdr_v[7:CD_TYPE_STARVED_LSB];
  assign rtx_crd_reclaim   = rx_hdr_v[CD_TYPE_RECLAIM_BIT];
  assign rx_hdr_valid      = rx_good_v || rx_shadow_good_v;
  assign rx_hdr_ack        = rx_hdr_v[23:16];
  assign rx_hdr_nak        = (rx_hdr_v[CD_TYPE_KIND_LSB+:CD_TYPE_KIND_W] == CD_KIND_NAK);
  assign rx_cum_ack        = rx_ack;

endmodule
