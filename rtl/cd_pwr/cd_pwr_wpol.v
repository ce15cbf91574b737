// Width policy. We measure load over windows of lclk cycles as the larger of
// the transmit and receive directions, each data flit counting four beats, and
// narrow the transmit direction after a full window that stays below a
// threshold. Percentages are compared without a multiplier: every flit adds
// 400 to a load sum and every cycle adds the threshold percentage to a
// threshold sum. Backlog, an idle transmitter about to enter STANDBY and an
// idle time of CD_PWR_CFG.IDLE cycles ask for x16 at once and restart the
// window, so a link only narrows under traffic that never pauses that long.
// Width LM flits are no load, replays included, and the width is held during
// a SLEEP or OFF handshake.

module cd_pwr_wpol (
    input  wire        lclk,
    input  wire        lrst_n,
    input  wire        wpol_en,
    input  wire        wpol_link_up,
    input  wire        wpol_hold,
    input  wire [15:0] wpol_window,
    input  wire [31:0] wpol_thr,
    input  wire        wpol_busy,
    input  wire [15:0] wpol_idle_timer,
    input  wire        wpol_tx_flit,
    input  wire        wpol_rx_flit,
    input  wire        wpol_tx_lm,
    input  wire        wpol_tx_lm_replay,
    input  wire        wpol_rx_lm,
    input  wire [ 8:0] wpol_backlog,
    input  wire        wpol_stby_due,
    output wire [ 1:0] wpol_width
);

  // The shared definitions are only partly used here
  // verilator lint_off UNUSEDPARAM
  `include "cd_flit_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SUM_W = 25;
  localparam integer PCT_W = 7;
  localparam [SUM_W-1:0] FLIT_LOAD = 25'd400;
  localparam [15:0] MIN_IDLE = 16'd8;
  localparam integer RX_DELAY = 3;

  // Threshold fields
  wire [PCT_W-1:0] wpol_x8_pct = wpol_thr[6:0];
  wire [PCT_W-1:0] wpol_x4_pct = wpol_thr[14:8];
  wire [7:0] wpol_backlog_thr = wpol_thr[23:16];

  // Reserved register bits
  // verilator lint_off UNUSEDSIGNAL
  wire [9:0] wpol_thr_unused = {wpol_thr[31:24], wpol_thr[15], wpol_thr[7]};
  // verilator lint_on UNUSEDSIGNAL

  reg [15:0] wpol_cycle_count;
  reg [SUM_W-1:0] wpol_tx_sum;
  reg [SUM_W-1:0] wpol_rx_sum;
  reg [SUM_W-1:0] wpol_x8_sum;
  reg [SUM_W-1:0] wpol_x4_sum;
  reg [1:0] wpol_width_q;
  reg [15:0] wpol_idle_count;
  reg wpol_tx_lm_due;
  reg wpol_rx_lm_due;
  reg [RX_DELAY-1:0] wpol_rx_delay;

  // Window end, then two evaluation stages
  reg wpol_end_s1;
  reg [SUM_W-1:0] wpol_tx_s1;
  reg [SUM_W-1:0] wpol_rx_s1;
  reg [SUM_W-1:0] wpol_x8_s1;
  reg [SUM_W-1:0] wpol_x4_s1;
  reg wpol_end_s2;
  reg [SUM_W-1:0] wpol_load_s2;
  reg [SUM_W-1:0] wpol_x8_s2;
  reg [SUM_W-1:0] wpol_x4_s2;
  reg [SUM_W-1:0] wpol_x8_up_s2;
  reg [SUM_W-1:0] wpol_x4_up_s2;
  reg [1:0] wpol_next_width;

  wire wpol_run = wpol_en & wpol_link_up;
  wire wpol_count = wpol_run & ~wpol_hold;
  wire wpol_window_end = (wpol_window != 16'd0) && (wpol_cycle_count == wpol_window - 16'd1);
  wire wpol_backlog_high = ({1'b0, wpol_backlog} > {2'b00, wpol_backlog_thr});
  wire [15:0] wpol_idle_limit = (wpol_idle_timer < MIN_IDLE) ? MIN_IDLE : wpol_idle_timer;
  wire wpol_idle_done = (wpol_idle_count >= wpol_idle_limit);
  wire wpol_widen_now = (wpol_backlog_high | wpol_stby_due | wpol_idle_done) & ~wpol_hold;
  wire wpol_tx_new = wpol_tx_flit & ~wpol_tx_lm_replay;
  wire wpol_tx_load = wpol_tx_new & ~wpol_tx_lm_due;
  wire wpol_rx_load = wpol_rx_delay[RX_DELAY-1] & ~wpol_rx_lm_due;
  wire [SUM_W-1:0] wpol_tx_add = wpol_tx_load ? FLIT_LOAD : {SUM_W{1'b0}};
  wire [SUM_W-1:0] wpol_rx_add = wpol_rx_load ? FLIT_LOAD : {SUM_W{1'b0}};
  wire [SUM_W-1:0] wpol_x8_add = {{(SUM_W - PCT_W) {1'b0}}, wpol_x8_pct};
  wire [SUM_W-1:0] wpol_x4_add = {{(SUM_W - PCT_W) {1'b0}}, wpol_x4_pct};

  // Idle time, counted whether or not STANDBY is enabled
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wpol_idle_count <= 16'd0;
    end else if (!wpol_run || wpol_busy) begin
      wpol_idle_count <= 16'd0;
    end else if (!wpol_idle_done) begin
      wpol_idle_count <= wpol_idle_count + 16'd1;
    end
  end

  // Width LM flits. cd_pck marks the LM flit as cd_rtx takes it, and the next
  // new data flit cd_rtx reports sent is that flit. cd_rtx flags its replays
  // itself, and they neither count nor take the mark. On receive cd_upk
  // reports the LM two cycles after cd_rtx counts its flit, so we count
  // received flits three cycles late and skip the one an LM report has
  // claimed. A mark or report in the cycle of another flit does both: that
  // flit clears the old mark and the new one is kept.
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wpol_tx_lm_due <= 1'b0;
      wpol_rx_lm_due <= 1'b0;
      wpol_rx_delay  <= {RX_DELAY{1'b0}};
    end else begin
      wpol_rx_delay  <= {wpol_rx_delay[RX_DELAY-2:0], wpol_rx_flit & wpol_run};
      wpol_tx_lm_due <= wpol_run & (wpol_tx_lm | (wpol_tx_lm_due & ~wpol_tx_new));
      wpol_rx_lm_due <= wpol_run & (wpol_rx_lm | (wpol_rx_lm_due & ~wpol_rx_delay[RX_DELAY-1]));
    end
  end

  // Window sums
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wpol_cycle_count <= 16'd0;
      wpol_tx_sum      <= {SUM_W{1'b0}};
      wpol_rx_sum      <= {SUM_W{1'b0}};
      wpol_x8_sum      <= {SUM_W{1'b0}};
      wpol_x4_sum      <= {SUM_W{1'b0}};
      wpol_end_s1      <= 1'b0;
      wpol_tx_s1       <= {SUM_W{1'b0}};
      wpol_rx_s1       <= {SUM_W{1'b0}};
      wpol_x8_s1       <= {SUM_W{1'b0}};
      wpol_x4_s1       <= {SUM_W{1'b0}};
    end else begin
      wpol_end_s1 <= 1'b0;
      if (!wpol_count || wpol_widen_now || wpol_window_end) begin
        wpol_cycle_count <= 16'd0;
        wpol_tx_sum      <= {SUM_W{1'b0}};
        wpol_rx_sum      <= {SUM_W{1'b0}};
        wpol_x8_sum      <= {SUM_W{1'b0}};
        wpol_x4_sum      <= {SUM_W{1'b0}};
      end else begin
        wpol_cycle_count <= wpol_cycle_count + 16'd1;
        wpol_tx_sum <= wpol_tx_sum + wpol_tx_add;
        wpol_rx_sum <= wpol_rx_sum + wpol_rx_add;
        wpol_x8_sum <= wpol_x8_sum + wpol_x8_add;
        wpol_x4_sum <= wpol_x4_sum + wpol_x4_add;
      end
      if (wpol_count && !wpol_widen_now && wpol_window_end) begin
        wpol_end_s1 <= 1'b1;
        wpol_tx_s1  <= wpol_tx_sum + wpol_tx_add;
        wpol_rx_s1  <= wpol_rx_sum + wpol_rx_add;
        wpol_x8_s1  <= wpol_x8_sum + wpol_x8_add;
        wpol_x4_s1  <= wpol_x4_sum + wpol_x4_add;
      end
    end
  end

  // Load and thresholds. Widening back from a narrow width needs half as much
  // again as narrowing did, so a load near a threshold does not toggle.
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wpol_end_s2   <= 1'b0;
      wpol_load_s2  <= {SUM_W{1'b0}};
      wpol_x8_s2    <= {SUM_W{1'b0}};
      wpol_x4_s2    <= {SUM_W{1'b0}};
      wpol_x8_up_s2 <= {SUM_W{1'b0}};
      wpol_x4_up_s2 <= {SUM_W{1'b0}};
    end else begin
      wpol_end_s2 <= wpol_end_s1 & wpol_count & ~wpol_widen_now;
      if (wpol_end_s1) begin
        wpol_load_s2  <= (wpol_tx_s1 > wpol_rx_s1) ? wpol_tx_s1 : wpol_rx_s1;
        wpol_x8_s2    <= wpol_x8_s1;
        wpol_x4_s2    <= wpol_x4_s1;
        wpol_x8_up_s2 <= wpol_x8_s1 + {1'b0, wpol_x8_s1[SUM_W-1:1]};
        wpol_x4_up_s2 <= wpol_x4_s1 + {1'b0, wpol_x4_s1[SUM_W-1:1]};
      end
    end
  end

  // Decision; a window without a single data flit keeps the width
  always @(*) begin
    wpol_next_width = wpol_width_q;
    if (wpol_load_s2 != {SUM_W{1'b0}}) begin
      case (wpol_width_q)
        CD_WIDTH_X8: begin
          if (wpol_load_s2 >= wpol_x8_up_s2) begin
            wpol_next_width = CD_WIDTH_X16;
          end else if (wpol_load_s2 < wpol_x4_s2) begin
            wpol_next_width = CD_WIDTH_X4;
          end
        end
        CD_WIDTH_X4: begin
          if (wpol_load_s2 >= wpol_x8_up_s2) begin
            wpol_next_width = CD_WIDTH_X16;
          end else if (wpol_load_s2 >= wpol_x4_up_s2) begin
            wpol_next_width = CD_WIDTH_X8;
          end
        end
        default: begin
          if (wpol_load_s2 < wpol_x4_s2) begin
            wpol_next_width = CD_WIDTH_X4;
          end else if (wpol_load_s2 < wpol_x8_s2) begin
            wpol_next_width = CD_WIDTH_X8;
          end
        end
      endcase
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wpol_width_q <= CD_WIDTH_X16;
    end else if (!wpol_run || wpol_widen_now) begin
      wpol_width_q <= CD_WIDTH_X16;
    end else if (wpol_end_s2 && !wpol_hold) begin
      wpol_width_q <= wpol_next_width;
    end
  end

  assign wpol_width = wpol_width_q;

endmodule
