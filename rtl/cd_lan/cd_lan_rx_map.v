// Front of the receive half: input registers, alignment and lane test of
// every physical lane, and the map that picks the receive lane of each
// logical lane.

module cd_lan_rx_map #(
    parameter integer LANES      = 18,
    parameter integer DATA_LANES = 16,
    parameter integer IDX_W      = 5,
    parameter integer WORD_W     = 32
) (
    input  wire                         lclk,
    input  wire                         lrst_n,
    input  wire [     LANES*WORD_W-1:0] phy_rx_data,
    input  wire [            LANES-1:0] phy_rx_eidle,
    input  wire [                  2:0] rx_mode,
    input  wire [ DATA_LANES*IDX_W-1:0] rx_map,
    input  wire [                  1:0] rx_width,
    input  wire                         fec_on,
    input  wire [                  3:0] lt_thresh,
    output wire [            LANES-1:0] align_ok,
    output wire [      LANES*IDX_W-1:0] align_id,
    output wire [            LANES-1:0] ltest_ok,
    output wire                         ltest_done,
    output wire [            LANES-1:0] rx_phys_err,
    output reg  [DATA_LANES*WORD_W-1:0] rx_word_r2,
    output reg  [       DATA_LANES-1:0] rx_eidle_r2,
    output reg  [       DATA_LANES-1:0] rx_active
);

  // The shared definitions are only partly used here
  // verilator lint_off UNUSEDPARAM
  `include "cd_flit_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DONE_W = 9;
  localparam integer DONE_WORDS = 2 * CD_LTEST_BLOCK + 8;
  localparam [DONE_W-1:0] DONE_LAST = DONE_WORDS[DONE_W-1:0] - 1'b1;
  localparam [IDX_W-1:0] X8_LANES = 5'd8;
  localparam [IDX_W-1:0] X4_LANES = 5'd4;
  localparam [IDX_W-1:0] X16_LANES = 5'd16;

  wire rx_clear = (rx_mode == CD_LMODE_QUIET) | (rx_mode == CD_LMODE_ALIGN);
  wire rx_ltest_mode = (rx_mode == CD_LMODE_LTEST);

  reg [IDX_W-1:0] rx_active_lanes;
  always @(*) begin
    case (rx_width)
      CD_WIDTH_X8: rx_active_lanes = X8_LANES;
      CD_WIDTH_X4: rx_active_lanes = X4_LANES;
      default:     rx_active_lanes = X16_LANES;
    endcase
  end

  // Receive words, physical order
  reg [LANES*WORD_W-1:0] rx_word_r1;
  reg [       LANES-1:0] rx_eidle_r1;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_word_r1  <= {(LANES * WORD_W) {1'b0}};
      rx_eidle_r1 <= {LANES{1'b1}};
    end else begin
      rx_word_r1  <= phy_rx_data;
      rx_eidle_r1 <= phy_rx_eidle;
    end
  end

  // Alignment and lane test per physical lane
  reg               rx_ltest_done;
  reg  [DONE_W-1:0] rx_done_cnt;
  wire [ LANES-1:0] rx_ltest_seen;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_phys
      cd_lan_rx_lane #(
          .IDX_W (IDX_W),
          .WORD_W(WORD_W),
          .LANES (LANES)
      ) u_lane (
          .lclk        (lclk),
          .lrst_n      (lrst_n),
          .rx_mode     (rx_mode),
          .ltest_frozen(rx_ltest_done),
          .fec_on      (fec_on),
          .lt_thresh   (lt_thresh),
          .rx_word_r1  (rx_word_r1[g*WORD_W+:WORD_W]),
          .align_ok    (align_ok[g]),
          .align_id    (align_id[g*IDX_W+:IDX_W]),
          .ltest_ok    (ltest_ok[g]),
          .ltest_seen  (rx_ltest_seen[g]),
          .lane_err    (rx_phys_err[g])
      );
    end
  endgenerate

  // The test window opens at the first header seen on any lane and closes
  // after two blocks, so every lane within the skew limit sees a whole block
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_done_cnt   <= {DONE_W{1'b0}};
      rx_ltest_done <= 1'b0;
    end else if (rx_clear) begin
      rx_done_cnt   <= {DONE_W{1'b0}};
      rx_ltest_done <= 1'b0;
    end else if (rx_ltest_mode && !rx_ltest_done && (rx_ltest_seen != {LANES{1'b0}})) begin
      rx_done_cnt   <= rx_done_cnt + 1'b1;
      rx_ltest_done <= (rx_done_cnt == DONE_LAST);
    end
  end

  assign ltest_done = rx_ltest_done;

  // Logical lanes through the map
  reg     [DATA_LANES*WORD_W-1:0] rx_word_r2_next;
  reg     [       DATA_LANES-1:0] rx_eidle_r2_next;
  reg     [       DATA_LANES-1:0] rx_active_next;
  reg     [            IDX_W-1:0] rx_lane_sel;

  integer l;
  always @(*) begin
    for (l = 0; l < DATA_LANES; l = l + 1) begin
      rx_lane_sel = rx_map[l*IDX_W+:IDX_W];
      if (rx_lane_sel >= LANES[IDX_W-1:0]) begin
        rx_lane_sel = {IDX_W{1'b0}};
      end
      rx_word_r2_next[l*WORD_W+:WORD_W] = rx_word_r1[rx_lane_sel*WORD_W+:WORD_W];
      rx_eidle_r2_next[l] = rx_eidle_r1[rx_lane_sel];
      rx_active_next[l] = (l[IDX_W-1:0] < rx_active_lanes);
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_word_r2  <= {(DATA_LANES * WORD_W) {1'b0}};
      rx_eidle_r2 <= {DATA_LANES{1'b1}};
      rx_active   <= {DATA_LANES{1'b0}};
    end else begin
      rx_word_r2  <= rx_word_r2_next;
      rx_eidle_r2 <= rx_eidle_r2_next;
      rx_active   <= rx_active_next;
    end
  end

endmodule
