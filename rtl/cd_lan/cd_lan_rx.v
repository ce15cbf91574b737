// Receive half of the lanes behind the map. A delay line per logical lane
// removes up to four words of skew, learned from the MARKER counts, and after
// a SYNC on every active lane the words are descrambled and packed back into
// beats by the width gearbox, whose phase counts the words since that SYNC. A
// lane beyond the width that wakes is synced on its own SYNC, so a wider width
// can start on the next beat without a common SYNC.

module cd_lan_rx #(
    parameter integer LANES      = 18,
    parameter integer DATA_LANES = 16,
    parameter integer IDX_W      = 5,
    parameter integer WORD_W     = 32,
    parameter integer BEAT_W     = 512
) (
    input  wire                        lclk,
    input  wire                        lrst_n,
    input  wire [DATA_LANES*WORD_W-1:0] rx_word_r2,
    input  wire [       DATA_LANES-1:0] rx_eidle_r2,
    input  wire [       DATA_LANES-1:0] rx_active,
    input  wire [            LANES-1:0] rx_phys_err,
    output wire                        lan_rtx_valid,
    output wire [          BEAT_W-1:0] lan_rtx_data,
    input  wire [                 2:0] rx_mode,
    input  wire [DATA_LANES*IDX_W-1:0] rx_map,
    input  wire [                 1:0] rx_width,
    input  wire                        fec_on,
    output wire                        deskew_ok,
    output wire                        sync_ok,
    output wire [           LANES-1:0] lane_err
);

  // The shared definitions are only partly used here
  // verilator lint_off UNUSEDPARAM
  `include "cd_flit_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PHASE_W = 2;
  localparam integer CNT_W = 8;
  localparam integer SKEW_W = 4;
  localparam integer DLY_W = 3;
  localparam integer TAPS = CD_DESKEW_MAX;
  localparam integer TAG_W = 16;
  localparam integer STEP_W = 4;
  localparam [STEP_W-1:0] SETTLE_WORDS = 4'd8;
  localparam [STEP_W-1:0] CHECK_WORDS = 4'd8;
  localparam integer SKEW_SPAN_I = 2 * CD_DESKEW_MAX;
  localparam [SKEW_W-1:0] SKEW_CENTER = CD_DESKEW_MAX[SKEW_W-1:0];
  localparam [SKEW_W-1:0] SKEW_SPAN = SKEW_SPAN_I[SKEW_W-1:0];
  localparam integer TAP_W = 2;

  // Deskew steps
  localparam [2:0] DS_WAIT = 3'd0;
  localparam [2:0] DS_DIFF = 3'd1;
  localparam [2:0] DS_MIN = 3'd2;
  localparam [2:0] DS_SET = 3'd3;
  localparam [2:0] DS_SETTLE = 3'd4;
  localparam [2:0] DS_CHECK = 3'd5;
  localparam [2:0] DS_DONE = 3'd6;

  wire rx_marker_mode = (rx_mode == CD_LMODE_MARKER);
  wire rx_data_mode = (rx_mode == CD_LMODE_DATA);

  integer l;
  genvar g;

  // Deskew
  reg [                  2:0] ds_step;
  reg [           STEP_W-1:0] ds_count;
  reg                         ds_slip;
  wire                        ds_check_bad;
  reg [ DATA_LANES*CNT_W-1:0] ds_snap;
  reg [DATA_LANES*SKEW_W-1:0] ds_skew;
  reg                         ds_skew_bad;
  reg [           SKEW_W-1:0] ds_skew_min;
  reg [ DATA_LANES*DLY_W-1:0] ds_delay;
  reg [       DATA_LANES-1:0] rx_marker_r2;
  reg [       DATA_LANES-1:0] rx_marker_r3;
  reg [       DATA_LANES-1:0] rx_sync_r3;
  reg [       DATA_LANES-1:0] rx_plain_r3;
  reg [       DATA_LANES-1:0] rx_count_eq_r3;
  reg [DATA_LANES*SKEW_W-1:0] ds_skew_next;
  reg                         ds_skew_bad_next;
  reg [           SKEW_W-1:0] ds_skew_min_next;
  reg [ DATA_LANES*DLY_W-1:0] ds_delay_next;
  reg                         ds_delay_bad_next;
  reg [            CNT_W-1:0] ds_diff;
  reg [           SKEW_W-1:0] ds_lane_skew;
  reg [DATA_LANES*WORD_W-1:0] rx_word_r3;
  reg [       DATA_LANES-1:0] rx_eidle_r3;

  // Bit 1 is set when no bit of the word is set and bit 0 when at most one
  // is. The pairs are merged in a tree, five levels deep, like the deskew
  // minimum below, and the exact compare shares it.
  function automatic [1:0] weight_low;
    input [WORD_W-1:0] word;
    reg [WORD_W-1:0] any;
    reg [WORD_W-1:0] many;
    integer s;
    integer b;
    begin
      any  = word;
      many = {WORD_W{1'b0}};
      for (s = 1; s < WORD_W; s = s * 2) begin
        for (b = 0; b < WORD_W; b = b + 2 * s) begin
          many[b] = many[b] | many[b+s] | (any[b] & any[b+s]);
          any[b]  = any[b] | any[b+s];
        end
      end
      weight_low = {~any[0], ~many[0]};
    end
  endfunction

  // Marker decode before and after the delay lines. With FEC on, SYNC and
  // zero words are taken within one bit.
  reg [DATA_LANES-1:0] rx_zero_r3;
  reg [DATA_LANES-1:0] rx_empty_r3;
  reg [             1:0] rx_sync_weight;
  reg [             1:0] rx_zero_weight;

  always @(*) begin
    for (l = 0; l < DATA_LANES; l = l + 1) begin
      rx_marker_r2[l] = (rx_word_r2[l*WORD_W+16+:TAG_W] == CD_MARKER_TAG) &&
          (rx_word_r2[l*WORD_W+:8] == l[7:0]);
      rx_marker_r3[l] = (rx_word_r3[l*WORD_W+16+:TAG_W] == CD_MARKER_TAG) &&
          (rx_word_r3[l*WORD_W+:8] == l[7:0]);
      rx_sync_weight = weight_low(rx_word_r3[l*WORD_W+:WORD_W] ^ CD_SYNC_WORD);
      rx_zero_weight = weight_low(rx_word_r3[l*WORD_W+:WORD_W]);
      rx_sync_r3[l]  = fec_on ? rx_sync_weight[0] : rx_sync_weight[1];
      rx_zero_r3[l]  = fec_on ? rx_zero_weight[0] : rx_zero_weight[1];
      rx_empty_r3[l] = rx_zero_weight[1];
      rx_plain_r3[l] = rx_zero_r3[l] || (rx_word_r3[l*WORD_W+16+:TAG_W] == CD_ALIGN_TAG);
      rx_count_eq_r3[l] = (rx_word_r3[l*WORD_W+8+:CNT_W] == rx_word_r3[8+:CNT_W]);
    end
  end

  // Skew of each lane against lane 0, offset by four to stay positive
  always @(*) begin
    ds_skew_next     = {(DATA_LANES * SKEW_W) {1'b0}};
    ds_skew_bad_next = 1'b0;
    for (l = 0; l < DATA_LANES; l = l + 1) begin
      ds_diff = ds_snap[l*CNT_W+:CNT_W] - ds_snap[0+:CNT_W] + {{(CNT_W - SKEW_W) {1'b0}}, SKEW_CENTER};
      ds_skew_next[l*SKEW_W+:SKEW_W] = ds_diff[SKEW_W-1:0];
      if (rx_active[l] && (ds_diff > {{(CNT_W - SKEW_W) {1'b0}}, SKEW_SPAN})) begin
        ds_skew_bad_next = 1'b1;
      end
    end
  end

  // The latest lane has the smallest count and gets no delay. The minimum is
  // a tree of pairs, four levels deep, because a chain over 16 lanes does
  // not fit in one cycle.
  reg     [SKEW_W-1:0] ds_min_node[0:DATA_LANES-1];
  integer              step;

  always @(*) begin
    for (l = 0; l < DATA_LANES; l = l + 1) begin
      ds_min_node[l] = rx_active[l] ? ds_skew[l*SKEW_W+:SKEW_W] : SKEW_SPAN;
    end
    for (step = 1; step < DATA_LANES; step = step * 2) begin
      for (l = 0; l < DATA_LANES; l = l + 2 * step) begin
        if (ds_min_node[l+step] < ds_min_node[l]) begin
          ds_min_node[l] = ds_min_node[l+step];
        end
      end
    end
    ds_skew_min_next = ds_min_node[0];
  end

  always @(*) begin
    ds_delay_next     = {(DATA_LANES * DLY_W) {1'b0}};
    ds_delay_bad_next = 1'b0;
    for (l = 0; l < DATA_LANES; l = l + 1) begin
      ds_lane_skew = ds_skew[l*SKEW_W+:SKEW_W] - ds_skew_min;
      if (rx_active[l]) begin
        ds_delay_next[l*DLY_W+:DLY_W] = ds_lane_skew[DLY_W-1:0];
        if (ds_lane_skew > SKEW_CENTER) begin
          ds_delay_bad_next = 1'b1;
        end
      end
    end
  end

  // With FEC on the check rides over one failing cycle
  assign ds_check_bad = ((rx_marker_r3 & rx_count_eq_r3) | ~rx_active) != {DATA_LANES{1'b1}};

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      ds_step     <= DS_WAIT;
      ds_slip     <= 1'b0;
      ds_count    <= {STEP_W{1'b0}};
      ds_snap     <= {(DATA_LANES * CNT_W) {1'b0}};
      ds_skew     <= {(DATA_LANES * SKEW_W) {1'b0}};
      ds_skew_bad <= 1'b0;
      ds_skew_min <= {SKEW_W{1'b0}};
      ds_delay    <= {(DATA_LANES * DLY_W) {1'b0}};
    end else if (!(rx_marker_mode || rx_data_mode)) begin
      ds_step  <= DS_WAIT;
      ds_count <= {STEP_W{1'b0}};
      ds_delay <= {(DATA_LANES * DLY_W) {1'b0}};
    end else begin
      case (ds_step)
        DS_WAIT: begin
          if (rx_marker_mode && ((rx_marker_r2 | ~rx_active) == {DATA_LANES{1'b1}})) begin
            for (l = 0; l < DATA_LANES; l = l + 1) begin
              ds_snap[l*CNT_W+:CNT_W] <= rx_word_r2[l*WORD_W+8+:CNT_W];
            end
            ds_step <= DS_DIFF;
          end
        end
        DS_DIFF: begin
          ds_skew     <= ds_skew_next;
          ds_skew_bad <= ds_skew_bad_next;
          ds_step     <= DS_MIN;
        end
        DS_MIN: begin
          ds_skew_min <= ds_skew_min_next;
          ds_step     <= ds_skew_bad ? DS_WAIT : DS_SET;
        end
        // A count hit by a bit error can give a delay beyond four words, which
        // we never load, so the taps stay in range while we wait again
        DS_SET: begin
          if (!ds_delay_bad_next) begin
            ds_delay <= ds_delay_next;
          end
          ds_count <= {STEP_W{1'b0}};
          ds_slip  <= 1'b0;
          ds_step  <= ds_delay_bad_next ? DS_WAIT : DS_SETTLE;
        end
        DS_SETTLE: begin
          ds_count <= ds_count + 1'b1;
          if (ds_count == SETTLE_WORDS) begin
            ds_count <= {STEP_W{1'b0}};
            ds_step  <= DS_CHECK;
          end
        end
        DS_CHECK: begin
          if (ds_check_bad) begin
            ds_slip <= 1'b1;
          end
          if (ds_check_bad && (!fec_on || ds_slip)) begin
            ds_step <= DS_WAIT;
          end else if (ds_count == CHECK_WORDS) begin
            ds_step <= DS_DONE;
          end else begin
            ds_count <= ds_count + 1'b1;
          end
        end
        default: ds_step <= DS_DONE;
      endcase
    end
  end

  assign deskew_ok = (ds_step == DS_DONE);

  // Delay lines, zero to four words
  reg     [DATA_LANES*WORD_W-1:0] rx_tap           [0:TAPS-1];
  reg     [       DATA_LANES-1:0] rx_eidle_tap     [0:TAPS-1];
  reg     [            DLY_W-1:0] rx_lane_delay;
  reg     [            TAP_W-1:0] rx_lane_tap;
  reg     [DATA_LANES*WORD_W-1:0] rx_word_r3_next;
  reg     [       DATA_LANES-1:0] rx_eidle_r3_next;
  integer                         t;

  always @(posedge lclk) begin
    rx_tap[0] <= rx_word_r2;
    for (t = 1; t < TAPS; t = t + 1) begin
      rx_tap[t] <= rx_tap[t-1];
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      for (t = 0; t < TAPS; t = t + 1) begin
        rx_eidle_tap[t] <= {DATA_LANES{1'b1}};
      end
    end else begin
      rx_eidle_tap[0] <= rx_eidle_r2;
      for (t = 1; t < TAPS; t = t + 1) begin
        rx_eidle_tap[t] <= rx_eidle_tap[t-1];
      end
    end
  end

  always @(*) begin
    for (l = 0; l < DATA_LANES; l = l + 1) begin
      rx_lane_delay = ds_delay[l*DLY_W+:DLY_W];
      rx_lane_tap   = rx_lane_delay[TAP_W-1:0] - 1'b1;
      if (rx_lane_delay == {DLY_W{1'b0}}) begin
        rx_word_r3_next[l*WORD_W+:WORD_W] = rx_word_r2[l*WORD_W+:WORD_W];
        rx_eidle_r3_next[l] = rx_eidle_r2[l];
      end else begin
        rx_word_r3_next[l*WORD_W+:WORD_W] = rx_tap[rx_lane_tap][l*WORD_W+:WORD_W];
        rx_eidle_r3_next[l] = rx_eidle_tap[rx_lane_tap][l];
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_word_r3  <= {(DATA_LANES * WORD_W) {1'b0}};
      rx_eidle_r3 <= {DATA_LANES{1'b1}};
    end else begin
      rx_word_r3  <= rx_word_r3_next;
      rx_eidle_r3 <= rx_eidle_r3_next;
    end
  end

  // SYNC, descrambling and the receive gearbox. The receiver also drops out
  // of sync when every active lane carries a plain zero or ALIGN word, which
  // scrambled data never does, so a partner that has left for training is not
  // descrambled into garbage beats.
  reg                            rx_synced;
  reg  [                    1:0] rx_width_q;
  reg  [         DATA_LANES-1:0] rx_lane_wait;
  wire [         DATA_LANES-1:0] rx_lane_join;
  reg  [            PHASE_W-1:0] rx_since_sync;
  reg  [            PHASE_W-1:0] rx_phase;
  reg  [DATA_LANES*CD_SCR_W-1:0] rx_scr_state;
  wire [  DATA_LANES*WORD_W-1:0] rx_keystream;
  wire [DATA_LANES*CD_SCR_W-1:0] rx_scr_next;
  reg  [             BEAT_W-1:0] rx_beat;
  reg                            rx_beat_valid;
  wire                           rx_sync_seen;
  wire                           rx_eidle_seen;
  wire [            PHASE_W-1:0] rx_phase_last;
  reg  [         DATA_LANES-1:0] rx_marker_miss;
  reg  [         DATA_LANES-1:0] rx_marker_miss_q;
  reg  [         DATA_LANES-1:0] rx_marker_err;

  assign rx_sync_seen = deskew_ok & ((rx_sync_r3 | ~rx_active) == {DATA_LANES{1'b1}});
  assign rx_eidle_seen = ((rx_eidle_r3 & rx_active) != {DATA_LANES{1'b0}}) |
      ((rx_plain_r3 | ~rx_active) == {DATA_LANES{1'b1}});
  assign rx_phase_last = {rx_width_q == CD_WIDTH_X4, rx_width_q != CD_WIDTH_X16};

  // Gearbox phase from the words since the last SYNC. A new receive width
  // leaves the count alone and no data word can move it, so a bit error in an
  // idle word cannot set a wrong phase. The SYNC of the switch restarts it.
  always @(*) begin
    case (rx_width_q)
      CD_WIDTH_X8: rx_phase = {1'b0, rx_since_sync[0]};
      CD_WIDTH_X4: rx_phase = rx_since_sync;
      default:     rx_phase = {PHASE_W{1'b0}};
    endcase
  end

  // A lane beyond the width waits for its SYNC after it was idle or sent a
  // plain zero word
  assign rx_lane_join = rx_lane_wait & ~rx_active & rx_sync_r3;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_lane_wait <= {DATA_LANES{1'b1}};
    end else begin
      for (l = 0; l < DATA_LANES; l = l + 1) begin
        if (rx_active[l] || rx_lane_join[l]) begin
          rx_lane_wait[l] <= 1'b0;
        end else if (rx_eidle_r3[l] || rx_empty_r3[l]) begin
          rx_lane_wait[l] <= 1'b1;
        end
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_width_q <= CD_WIDTH_X16;
    end else begin
      rx_width_q <= rx_width;
    end
  end

  generate
    for (g = 0; g < DATA_LANES; g = g + 1) begin : g_descr
      cd_lan_ks #(
          .STATE_W(CD_SCR_W),
          .WORD_W (WORD_W)
      ) u_ks (
          .state     (rx_scr_state[g*CD_SCR_W+:CD_SCR_W]),
          .keystream (rx_keystream[g*WORD_W+:WORD_W]),
          .state_next(rx_scr_next[g*CD_SCR_W+:CD_SCR_W])
      );
    end
  endgenerate

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_synced     <= 1'b0;
      rx_since_sync <= {PHASE_W{1'b0}};
      rx_scr_state  <= {(DATA_LANES * CD_SCR_W) {1'b0}};
      rx_beat_valid <= 1'b0;
    end else begin
      rx_beat_valid <= 1'b0;
      if (!deskew_ok) begin
        rx_synced     <= 1'b0;
        rx_since_sync <= {PHASE_W{1'b0}};
      end else if (rx_sync_seen) begin
        rx_synced     <= 1'b1;
        rx_since_sync <= {PHASE_W{1'b0}};
        for (l = 0; l < DATA_LANES; l = l + 1) begin
          rx_scr_state[l*CD_SCR_W+:CD_SCR_W] <= CD_SCR_SEED_BASE ^ l[CD_SCR_W-1:0];
        end
      end else if (rx_synced && rx_eidle_seen) begin
        rx_synced     <= 1'b0;
        rx_since_sync <= {PHASE_W{1'b0}};
      end else if (rx_synced) begin
        for (l = 0; l < DATA_LANES; l = l + 1) begin
          if (rx_lane_join[l]) begin
            rx_scr_state[l*CD_SCR_W+:CD_SCR_W] <= CD_SCR_SEED_BASE ^ l[CD_SCR_W-1:0];
          end else begin
            rx_scr_state[l*CD_SCR_W+:CD_SCR_W] <= rx_scr_next[l*CD_SCR_W+:CD_SCR_W];
          end
        end
        rx_since_sync <= rx_since_sync + 1'b1;
        rx_beat_valid <= rx_data_mode & (rx_phase == rx_phase_last);
      end
    end
  end

  // Lane-major packing: beat word w comes from logical lane w/R at phase w%R
  integer w;
  always @(posedge lclk) begin
    if (rx_synced && !rx_sync_seen && !rx_eidle_seen) begin
      for (w = 0; w < DATA_LANES; w = w + 1) begin
        case (rx_width_q)
          CD_WIDTH_X8: begin
            if (rx_phase[0] == w[0]) begin
              rx_beat[w*WORD_W+:WORD_W] <= rx_word_r3[(w/2)*WORD_W+:WORD_W] ^
                  rx_keystream[(w/2)*WORD_W+:WORD_W];
            end
          end
          CD_WIDTH_X4: begin
            if (rx_phase == w[1:0]) begin
              rx_beat[w*WORD_W+:WORD_W] <= rx_word_r3[(w/4)*WORD_W+:WORD_W] ^
                  rx_keystream[(w/4)*WORD_W+:WORD_W];
            end
          end
          default: begin
            rx_beat[w*WORD_W+:WORD_W] <= rx_word_r3[w*WORD_W+:WORD_W] ^ rx_keystream[w*WORD_W+:WORD_W];
          end
        endcase
      end
    end
  end

  assign lan_rtx_valid = rx_beat_valid;
  assign lan_rtx_data  = rx_beat;
  assign sync_ok       = rx_synced & deskew_ok;

  // Marker errors between deskew and SYNC, on the receive lane of each
  // logical lane. With FEC on only the second bad word in a row counts.
  always @(*) begin
    for (l = 0; l < DATA_LANES; l = l + 1) begin
      rx_marker_miss[l] = rx_marker_mode & deskew_ok & ~rx_synced & ~rx_sync_seen & rx_active[l] &
          ~rx_marker_r3[l];
    end
    rx_marker_err = rx_marker_miss & (~{DATA_LANES{fec_on}} | rx_marker_miss_q);
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_marker_miss_q <= {DATA_LANES{1'b0}};
    end else begin
      rx_marker_miss_q <= rx_marker_miss;
    end
  end

  reg [LANES-1:0] rx_lane_err;
  integer p;
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_lane_err <= {LANES{1'b0}};
    end else begin
      rx_lane_err <= rx_phys_err;
      for (p = 0; p < LANES; p = p + 1) begin
        for (l = 0; l < DATA_LANES; l = l + 1) begin
          if (rx_marker_err[l] && (rx_map[l*IDX_W+:IDX_W] == p[IDX_W-1:0])) begin
            rx_lane_err[p] <= 1'b1;
          end
        end
      end
    end
  end

  assign lane_err = rx_lane_err;

endmodule
