// Training checks on one physical receive lane. In ALIGN mode the lane locks
// on the far physical lane number after eight equal ALIGN words. In LTEST
// mode it waits for the LTEST header of that far lane, then compares every
// word against the pattern seeded from that number, block after block, and
// passes once a whole block has arrived with no error seen since the header.
// A lane that has not passed when the lane test ends counts one lane error,
// so a dead lane that never locks still shows in its counter.

module cd_lan_rx_lane #(
    parameter integer IDX_W  = 5,
    parameter integer WORD_W = 32,
    parameter integer LANES  = 18
) (
    input  wire              lclk,
    input  wire              lrst_n,
    input  wire [       2:0] rx_mode,
    input  wire              ltest_frozen,
    input  wire              fec_on,
    input  wire [       3:0] lt_thresh,
    input  wire [WORD_W-1:0] rx_word_r1,
    output wire              align_ok,
    output wire [ IDX_W-1:0] align_id,
    output wire              ltest_ok,
    output wire              ltest_seen,
    output wire              lane_err
);

  // The shared definitions are only partly used here
  // verilator lint_off UNUSEDPARAM
  `include "cd_flit_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LOCK_CNT_W = 4;
  localparam [LOCK_CNT_W-1:0] LOCK_WORDS = 4'd8;
  localparam integer LTEST_POS_W = 7;
  localparam integer LTEST_LAST_I = CD_LTEST_BLOCK - 1;
  localparam [LTEST_POS_W-1:0] LTEST_LAST = LTEST_LAST_I[LTEST_POS_W-1:0];
  localparam integer TAG_W = 16;
  localparam integer PAD_W = 11;
  localparam integer BAD_W = 4;
  localparam [BAD_W-1:0] BAD_MAX = 4'd15;

  wire rx_clear = (rx_mode == CD_LMODE_QUIET);
  wire rx_align_mode = (rx_mode == CD_LMODE_ALIGN);
  wire rx_ltest_mode = (rx_mode == CD_LMODE_LTEST);

  // Word decode
  wire [TAG_W-1:0] rx_tag = rx_word_r1[WORD_W-1-:TAG_W];
  wire [IDX_W-1:0] rx_id = rx_word_r1[IDX_W-1:0];
  wire rx_pad_zero = (rx_word_r1[IDX_W+:PAD_W] == {PAD_W{1'b0}});
  wire rx_id_ok = (rx_id < LANES[IDX_W-1:0]);
  wire rx_is_align = (rx_tag == CD_ALIGN_TAG) & rx_pad_zero & rx_id_ok;

  // Alignment
  reg [LOCK_CNT_W-1:0] lane_lock_cnt;
  reg [IDX_W-1:0] lane_last_id;
  reg lane_align_ok;
  reg [IDX_W-1:0] lane_align_id;
  reg lane_align_err;
  reg lane_slip;
  reg lane_wrong_q;
  wire rx_align_next;
  wire rx_align_wrong;
  wire rx_is_header = (rx_tag == CD_LTEST_TAG) & rx_pad_zero & (rx_id == lane_align_id);

  // With FEC on, one word that breaks a run of ALIGN words is skipped: the
  // count and the last lane number are held, and only a second bad word in a
  // row restarts the run. After lock, a wrong ALIGN word counts as a lane
  // error only when the word before it was wrong too.
  assign rx_align_next = rx_is_align & (rx_id == lane_last_id) & (lane_lock_cnt != {LOCK_CNT_W{1'b0}});
  assign rx_align_wrong = lane_align_ok & (rx_tag == CD_ALIGN_TAG) & (rx_id != lane_align_id);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      lane_lock_cnt  <= {LOCK_CNT_W{1'b0}};
      lane_last_id   <= {IDX_W{1'b0}};
      lane_align_ok  <= 1'b0;
      lane_align_id  <= {IDX_W{1'b0}};
      lane_align_err <= 1'b0;
      lane_slip      <= 1'b0;
      lane_wrong_q   <= 1'b0;
    end else if (rx_clear) begin
      lane_lock_cnt  <= {LOCK_CNT_W{1'b0}};
      lane_align_ok  <= 1'b0;
      lane_align_err <= 1'b0;
      lane_slip      <= 1'b0;
      lane_wrong_q   <= 1'b0;
    end else if (rx_align_mode) begin
      lane_align_err <= rx_align_wrong & (~fec_on | lane_wrong_q);
      lane_wrong_q   <= rx_align_wrong;
      if (lane_align_ok) begin
        lane_slip <= 1'b0;
      end else if (fec_on && !rx_align_next && !lane_slip &&
                   (lane_lock_cnt != {LOCK_CNT_W{1'b0}})) begin
        lane_slip <= 1'b1;
      end else begin
        lane_slip <= 1'b0;
        if (!rx_is_align) begin
          lane_lock_cnt <= {LOCK_CNT_W{1'b0}};
        end else if ((rx_id == lane_last_id) && (lane_lock_cnt != {LOCK_CNT_W{1'b0}})) begin
          lane_lock_cnt <= lane_lock_cnt + 1'b1;
          if (lane_lock_cnt == LOCK_WORDS - 1'b1) begin
            lane_align_ok <= 1'b1;
            lane_align_id <= rx_id;
          end
        end else begin
          lane_lock_cnt <= {{(LOCK_CNT_W - 1) {1'b0}}, 1'b1};
        end
        lane_last_id <= rx_id;
      end
    end else begin
      lane_align_err <= 1'b0;
      lane_wrong_q   <= 1'b0;
    end
  end

  // Lane test
  reg lane_seen;
  reg [LTEST_POS_W-1:0] lane_pos;
  reg [CD_SCR_W-1:0] lane_state;
  reg lane_pass;
  reg lane_fail;
  reg lane_test_err;
  reg [BAD_W-1:0] lane_bad_cnt;
  wire [BAD_W-1:0] lane_bad_base;
  wire lane_over;
  wire [WORD_W-1:0] lane_keystream;
  wire [CD_SCR_W-1:0] lane_state_next;
  wire [CD_SCR_W-1:0] lane_seed = CD_SCR_SEED_BASE ^ {{(CD_SCR_W - IDX_W) {1'b0}}, lane_align_id};
  wire [WORD_W-1:0] lane_header = {CD_LTEST_TAG, {PAD_W{1'b0}}, lane_align_id};
  wire [WORD_W-1:0] lane_expect;
  wire lane_check;
  wire lane_mismatch;

  cd_lan_ks #(
      .STATE_W(CD_SCR_W),
      .WORD_W (WORD_W)
  ) u_ks (
      .state     (lane_state),
      .keystream (lane_keystream),
      .state_next(lane_state_next)
  );

  assign lane_expect = (lane_pos == {LTEST_POS_W{1'b0}}) ? lane_header : lane_keystream;
  assign lane_check = rx_ltest_mode & ~ltest_frozen & lane_align_ok;
  assign lane_mismatch = lane_seen & (rx_word_r1 != lane_expect);

  // Bad words of the current block. With FEC off the first one fails the
  // lane, with FEC on the one after lt_thresh of them.
  assign lane_bad_base = (lane_pos == {LTEST_POS_W{1'b0}}) ? {BAD_W{1'b0}} : lane_bad_cnt;
  assign lane_over = lane_mismatch & (~fec_on | (lane_bad_base >= lt_thresh));

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      lane_seen     <= 1'b0;
      lane_pos      <= {LTEST_POS_W{1'b0}};
      lane_state    <= CD_SCR_SEED_BASE;
      lane_pass     <= 1'b0;
      lane_fail     <= 1'b0;
      lane_test_err <= 1'b0;
      lane_bad_cnt  <= {BAD_W{1'b0}};
    end else if (rx_clear || rx_align_mode) begin
      lane_seen     <= 1'b0;
      lane_pos      <= {LTEST_POS_W{1'b0}};
      lane_pass     <= 1'b0;
      lane_fail     <= 1'b0;
      lane_test_err <= 1'b0;
      lane_bad_cnt  <= {BAD_W{1'b0}};
    end else if (lane_check) begin
      lane_test_err <= lane_over;
      if (!lane_seen) begin
        lane_bad_cnt <= {BAD_W{1'b0}};
        if (rx_is_header) begin
          lane_seen  <= 1'b1;
          lane_pos   <= {{(LTEST_POS_W - 1) {1'b0}}, 1'b1};
          lane_state <= lane_seed;
        end
      end else begin
        lane_pos   <= (lane_pos == LTEST_LAST) ? {LTEST_POS_W{1'b0}} : lane_pos + 1'b1;
        lane_state <= (lane_pos == {LTEST_POS_W{1'b0}}) ? lane_seed : lane_state_next;
        if (lane_mismatch && (lane_bad_base != BAD_MAX)) begin
          lane_bad_cnt <= lane_bad_base + 1'b1;
        end else begin
          lane_bad_cnt <= lane_bad_base;
        end
        if (lane_over) begin
          lane_fail <= 1'b1;
        end else if (lane_pos == LTEST_LAST) begin
          lane_pass <= 1'b1;
        end
      end
    end else begin
      lane_test_err <= 1'b0;
    end
  end

  // Lane test end
  reg lane_frozen_q;
  reg lane_missed;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      lane_frozen_q <= 1'b0;
      lane_missed   <= 1'b0;
    end else begin
      lane_frozen_q <= ltest_frozen;
      lane_missed   <= ltest_frozen & ~lane_frozen_q & ~(lane_pass & ~lane_fail);
    end
  end

  assign align_ok   = lane_align_ok;
  assign align_id   = lane_align_id;
  assign ltest_ok   = lane_pass & ~lane_fail;
  assign ltest_seen = lane_seen;
  assign lane_err   = lane_align_err | lane_test_err | lane_missed;

endmodule
