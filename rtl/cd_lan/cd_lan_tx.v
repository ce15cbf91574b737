// Transmit half of the lanes, clocked by the gated transmit clock. A beat is
// taken when the width gearbox is at phase 0 and goes out lane-major over
// 16/W cycles, each physical lane scrambling the words of the logical lane
// mapped onto it. The same per-lane LFSR also makes the lane test pattern,
// seeded from the physical lane number after each LTEST header. In DATA
// mode every beat is sent at the width of its tag from cd_rtx. A new tag
// costs one cycle, in which the lanes of the new width send SYNC. A lane
// that cd_trn wakes beyond the width gets its own SYNC and scrambled idle
// words, and a lane that leaves the width sends zero words.

module cd_lan_tx #(
    parameter integer LANES      = 18,
    parameter integer DATA_LANES = 16,
    parameter integer IDX_W      = 5,
    parameter integer WORD_W     = 32,
    parameter integer BEAT_W     = 512
) (
    input  wire                        tclk,
    input  wire                        lrst_n,
    input  wire                        tx_on,
    input  wire                        tx_wake,
    output wire                        tx_sync_sent,
    input  wire                        rtx_lan_valid,
    input  wire [          BEAT_W-1:0] rtx_lan_data,
    input  wire [                 1:0] rtx_lan_width,
    output wire                        lan_rtx_ready,
    input  wire [                 2:0] tx_mode,
    input  wire [DATA_LANES*IDX_W-1:0] tx_map,
    input  wire [                 1:0] tx_width,
    input  wire [                 1:0] tx_run_width,
    output wire [    LANES*WORD_W-1:0] phy_tx_data
);

  // The shared definitions are only partly used here
  // verilator lint_off UNUSEDPARAM
  `include "cd_flit_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PHASE_W = 2;
  localparam integer LOGICAL_W = 4;
  localparam integer LTEST_POS_W = 7;
  localparam integer MARKER_CNT_W = 8;
  localparam integer LTEST_LAST_I = CD_LTEST_BLOCK - 1;
  localparam [LTEST_POS_W-1:0] LTEST_LAST = LTEST_LAST_I[LTEST_POS_W-1:0];
  localparam [IDX_W-1:0] X8_LANES = 5'd8;
  localparam [IDX_W-1:0] X4_LANES = 5'd4;
  localparam [IDX_W-1:0] X16_LANES = 5'd16;

  // Mode decode
  wire                       tx_align_mode = (tx_mode == CD_LMODE_ALIGN);
  wire                       tx_ltest_mode = (tx_mode == CD_LMODE_LTEST);
  wire                       tx_marker_mode = (tx_mode == CD_LMODE_MARKER);
  wire                       tx_data_mode = (tx_mode == CD_LMODE_DATA);

  // Gearbox state
  reg                        tx_marker_q;
  reg  [        PHASE_W-1:0] tx_phase;
  reg                        tx_sync_pend;
  reg                        tx_sync_sent_q;
  reg  [         BEAT_W-1:0] tx_beat_s1;
  reg  [        PHASE_W-1:0] tx_sel_s1;
  reg                        tx_live_s1;
  reg  [                1:0] tx_width_q;
  reg  [                1:0] tx_width_next;

  // Training word state
  reg  [    LTEST_POS_W-1:0] tx_ltest_pos;
  reg  [   MARKER_CNT_W-1:0] tx_marker_cnt;

  // Lane assignment from the map
  reg  [          LANES-1:0] tx_lane_used;
  reg  [          LANES-1:0] tx_lane_used_q;
  reg  [          LANES-1:0] tx_lane_beat;
  reg  [LANES*LOGICAL_W-1:0] tx_lane_logical;
  reg  [          LANES-1:0] tx_lane_used_next;
  reg  [          LANES-1:0] tx_lane_beat_next;
  reg  [LANES*LOGICAL_W-1:0] tx_lane_logical_next;
  reg  [          IDX_W-1:0] tx_beat_lanes;
  reg  [          IDX_W-1:0] tx_run_lanes;
  reg  [          IDX_W-1:0] tx_used_lanes;

  wire                       tx_run;
  wire                       tx_switch;
  wire                       tx_sync_now;
  wire [        PHASE_W-1:0] tx_phase_cur;
  wire [        PHASE_W-1:0] tx_phase_last;
  wire                       tx_take;
  wire                       tx_marker_live;

  // Beat handshake
  assign tx_run = tx_data_mode & tx_on;
  assign tx_sync_now = tx_run & (tx_sync_pend | tx_wake);
  assign tx_phase_cur = tx_sync_now ? {PHASE_W{1'b0}} : tx_phase;
  assign tx_phase_last = {tx_width_next == CD_WIDTH_X4, tx_width_next != CD_WIDTH_X16};
  assign tx_switch = tx_run & (tx_phase_cur == {PHASE_W{1'b0}}) & (rtx_lan_width != tx_width_q);
  assign tx_take = tx_run & (tx_phase_cur == {PHASE_W{1'b0}}) & ~tx_switch;
  assign lan_rtx_ready = tx_take;
  assign tx_sync_sent = tx_sync_sent_q;

  // The lane assignment is registered from the map, so MARKER words start one
  // cycle into MARKER mode, when the new map has reached it
  assign tx_marker_live = tx_marker_mode & tx_marker_q;

  always @(posedge tclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_marker_q <= 1'b0;
    end else begin
      tx_marker_q <= tx_marker_mode;
    end
  end

  always @(posedge tclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_phase       <= {PHASE_W{1'b0}};
      tx_sync_pend   <= 1'b1;
      tx_sync_sent_q <= 1'b0;
      tx_sel_s1      <= {PHASE_W{1'b0}};
      tx_live_s1     <= 1'b0;
    end else begin
      tx_sync_sent_q <= tx_sync_now;
      if (!tx_run) begin
        tx_phase     <= {PHASE_W{1'b0}};
        tx_sync_pend <= 1'b1;
        tx_live_s1   <= 1'b0;
      end else if (tx_switch) begin
        tx_phase     <= {PHASE_W{1'b0}};
        tx_sync_pend <= 1'b1;
        tx_live_s1   <= 1'b0;
      end else begin
        tx_phase     <= (tx_phase_cur == tx_phase_last) ? {PHASE_W{1'b0}} : tx_phase_cur + 1'b1;
        tx_sync_pend <= 1'b0;
        tx_sel_s1    <= tx_phase_cur;
        tx_live_s1   <= 1'b1;
      end
    end
  end

  // Beat holding register; an idle beat is zero before scrambling. It has a
  // reset because the lane selects mix each bit with its inverse, and netlist
  // simulation would carry an unreset X onto unused lanes.
  always @(posedge tclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_beat_s1 <= {BEAT_W{1'b0}};
    end else if (tx_take) begin
      tx_beat_s1 <= rtx_lan_valid ? rtx_lan_data : {BEAT_W{1'b0}};
    end
  end

  // Lane test position and marker count
  always @(posedge tclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_ltest_pos  <= {LTEST_POS_W{1'b0}};
      tx_marker_cnt <= {MARKER_CNT_W{1'b0}};
    end else begin
      if (tx_ltest_mode) begin
        tx_ltest_pos <= (tx_ltest_pos == LTEST_LAST) ? {LTEST_POS_W{1'b0}} : tx_ltest_pos + 1'b1;
      end else begin
        tx_ltest_pos <= {LTEST_POS_W{1'b0}};
      end
      if (tx_marker_mode) begin
        tx_marker_cnt <= tx_marker_cnt + 1'b1;
      end
    end
  end

  // Gearbox width: training width outside DATA, in it the tag of each beat,
  // switched one cycle ahead of the beat so that the SYNC goes on the lanes
  // of the new width. cd_rtx changes the tag only after idle beats. Through
  // STANDBY the width is held, because cd_trn may already show a newer width
  // than the tag of the first beat after the wake, and the wake SYNC must go
  // on the lanes of that beat.
  always @(*) begin
    tx_width_next = tx_width_q;
    if (!tx_data_mode) begin
      tx_width_next = tx_width;
    end else if (tx_take || tx_switch) begin
      tx_width_next = rtx_lan_width;
    end
  end

  always @(posedge tclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_width_q <= CD_WIDTH_X16;
    end else begin
      tx_width_q <= tx_width_next;
    end
  end

  // Lanes that carry beat words, and lanes kept running, which is the wider
  // of the gearbox width and the width cd_trn keeps powered
  function automatic [IDX_W-1:0] width_lanes;
    input [1:0] width;
    begin
      case (width)
        CD_WIDTH_X8: width_lanes = X8_LANES;
        CD_WIDTH_X4: width_lanes = X4_LANES;
        default:     width_lanes = X16_LANES;
      endcase
    end
  endfunction

  always @(*) begin
    tx_beat_lanes = width_lanes(tx_width_next);
    tx_run_lanes  = tx_data_mode ? width_lanes(tx_run_width) : tx_beat_lanes;
    tx_used_lanes = (tx_run_lanes > tx_beat_lanes) ? tx_run_lanes : tx_beat_lanes;
  end

  // Physical lane of each logical lane, inverted once per cycle from the map
  integer p;
  integer l;
  always @(*) begin
    tx_lane_used_next    = {LANES{1'b0}};
    tx_lane_beat_next    = {LANES{1'b0}};
    tx_lane_logical_next = {(LANES * LOGICAL_W) {1'b0}};
    for (p = 0; p < LANES; p = p + 1) begin
      for (l = 0; l < DATA_LANES; l = l + 1) begin
        if ((l < tx_used_lanes) && (tx_map[l*IDX_W+:IDX_W] == p[IDX_W-1:0])) begin
          tx_lane_used_next[p] = 1'b1;
          tx_lane_beat_next[p] = (l < tx_beat_lanes);
          tx_lane_logical_next[p*LOGICAL_W+:LOGICAL_W] = l[LOGICAL_W-1:0];
        end
      end
    end
  end

  always @(posedge tclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_lane_used    <= {LANES{1'b0}};
      tx_lane_used_q  <= {LANES{1'b0}};
      tx_lane_beat    <= {LANES{1'b0}};
      tx_lane_logical <= {(LANES * LOGICAL_W) {1'b0}};
    end else begin
      tx_lane_used    <= tx_lane_used_next;
      tx_lane_used_q  <= tx_lane_used;
      tx_lane_beat    <= tx_lane_beat_next;
      tx_lane_logical <= tx_lane_logical_next;
    end
  end

  // Beat word of each logical lane in the current phase
  reg [DATA_LANES*WORD_W-1:0] tx_logical_word;
  reg [        LOGICAL_W-1:0] tx_word_idx;

  always @(*) begin
    for (l = 0; l < DATA_LANES; l = l + 1) begin
      case (tx_width_q)
        CD_WIDTH_X8: tx_word_idx = {l[2:0], tx_sel_s1[0]};
        CD_WIDTH_X4: tx_word_idx = {l[1:0], tx_sel_s1};
        default:     tx_word_idx = l[LOGICAL_W-1:0];
      endcase
      tx_logical_word[l*WORD_W+:WORD_W] = tx_beat_s1[tx_word_idx*WORD_W+:WORD_W];
    end
  end

  // Per physical lane: word select, scrambler and output word
  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wire [LOGICAL_W-1:0] lane_logical = tx_lane_logical[g*LOGICAL_W+:LOGICAL_W];
      wire lane_used = tx_lane_used[g];
      wire lane_beat = tx_lane_beat[g];
      wire lane_sync = (tx_sync_now & lane_beat) | (tx_run & ~tx_lane_used_q[g]);
      reg lane_left;
      wire lane_live = tx_run & tx_live_s1 & lane_used & ~lane_left;
      reg [WORD_W-1:0] lane_beat_word;
      reg [CD_SCR_W-1:0] lane_scr_state;
      wire [WORD_W-1:0] lane_keystream;
      wire [CD_SCR_W-1:0] lane_scr_next;
      reg [WORD_W-1:0] lane_word;
      reg [WORD_W-1:0] lane_phy_word;
      wire [IDX_W-1:0] lane_phys_id = g;
      wire [  CD_SCR_W-1:0] lane_phys_seed = CD_SCR_SEED_BASE ^ {{(CD_SCR_W - IDX_W) {1'b0}}, lane_phys_id};
      wire [  CD_SCR_W-1:0] lane_logical_seed = CD_SCR_SEED_BASE ^ {{(CD_SCR_W - LOGICAL_W) {1'b0}}, lane_logical};

      // The map takes good lanes in increasing order, so logical lane k never
      // sits below physical lane k and this lane picks from lanes 0 to g only
      integer k;
      always @(*) begin
        lane_beat_word = {WORD_W{1'b0}};
        for (k = 0; (k < DATA_LANES) && (k <= g); k = k + 1) begin
          lane_beat_word = lane_beat_word |
              ({WORD_W{lane_logical == k[LOGICAL_W-1:0]}} & tx_logical_word[k*WORD_W+:WORD_W]);
        end
      end

      // Lane left behind by a narrowing switch
      always @(posedge tclk or negedge lrst_n) begin
        if (!lrst_n) begin
          lane_left <= 1'b0;
        end else if (!tx_run || !lane_used || lane_beat) begin
          lane_left <= 1'b0;
        end else if (tx_sync_now) begin
          lane_left <= 1'b1;
        end
      end

      cd_lan_ks #(
          .STATE_W(CD_SCR_W),
          .WORD_W (WORD_W)
      ) u_ks (
          .state     (lane_scr_state),
          .keystream (lane_keystream),
          .state_next(lane_scr_next)
      );

      // Scrambler state
      always @(posedge tclk or negedge lrst_n) begin
        if (!lrst_n) begin
          lane_scr_state <= CD_SCR_SEED_BASE;
        end else if (tx_ltest_mode) begin
          lane_scr_state <= (tx_ltest_pos == {LTEST_POS_W{1'b0}}) ? lane_phys_seed : lane_scr_next;
        end else if (lane_sync && lane_used) begin
          lane_scr_state <= lane_logical_seed;
        end else if (lane_live) begin
          lane_scr_state <= lane_scr_next;
        end
      end

      // Word on the wire
      always @(*) begin
        lane_word = {WORD_W{1'b0}};
        if (tx_align_mode) begin
          lane_word = {CD_ALIGN_TAG, 11'b0, lane_phys_id};
        end else if (tx_ltest_mode) begin
          if (tx_ltest_pos == {LTEST_POS_W{1'b0}}) begin
            lane_word = {CD_LTEST_TAG, 11'b0, lane_phys_id};
          end else begin
            lane_word = lane_keystream;
          end
        end else if (tx_marker_live && lane_used) begin
          lane_word = {CD_MARKER_TAG, tx_marker_cnt, 3'b0, 1'b0, lane_logical};
        end else if (lane_sync && lane_used) begin
          lane_word = CD_SYNC_WORD;
        end else if (lane_live) begin
          lane_word = (lane_beat ? lane_beat_word : {WORD_W{1'b0}}) ^ lane_keystream;
        end
      end

      always @(posedge tclk or negedge lrst_n) begin
        if (!lrst_n) begin
          lane_phy_word <= {WORD_W{1'b0}};
        end else begin
          lane_phy_word <= lane_word;
        end
      end

      assign phy_tx_data[g*WORD_W+:WORD_W] = lane_phy_word;
    end
  endgenerate

endmodule
