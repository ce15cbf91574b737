// Transmit STANDBY on the free-running lclk. After the configured number of
// cycles with every unit idle and nothing to send, the transmitter is turned
// off, its lanes go to P1 and the transmit clock stops. Any work, a change of
// link state or clearing STANDBY_EN wakes it: the lanes go back to P0, and once
// every enabled lane acknowledges with its PLL locked the transmitter is turned
// on again, which makes cd_lan send SYNC. Each wake reports the cycles it took
// beyond the PHY's own P1-to-P0 time. SLEEP and OFF hold the machine in ON.
// A transmitter narrowed by the width policy waits at the end of its idle time
// (stby_due) until it runs at full width again, so every wake is at x16.

module cd_pwr_stby #(
    parameter integer LANES  = 18,
    parameter integer IDLE_N = 7
) (
    input  wire               lclk,
    input  wire               lrst_n,
    input  wire               stby_hold,
    input  wire               trn_link_up,
    input  wire               cfg_standby_en,
    input  wire [       15:0] cfg_idle_timer,
    input  wire [ IDLE_N-1:0] unit_idle,
    input  wire               rtx_pwr_tx_busy,
    input  wire               stby_narrow,
    input  wire [  LANES-1:0] lane_en,
    input  wire [2*LANES-1:0] phy_pwr_ack,
    input  wire [  LANES-1:0] phy_pll_lock,
    output wire               stby_tx_on,
    output wire               stby_clk_en,
    output wire               stby_lanes_off,
    output wire               stby_active,
    output wire               stby_due,
    output wire               stby_wake_valid,
    output wire [       15:0] stby_wake_lat
);

  `include "cd_flit_defs.vh"

  localparam [1:0] ST_ON = 2'd0;
  localparam [1:0] ST_DRAIN = 2'd1;
  localparam [1:0] ST_OFF = 2'd2;
  localparam [1:0] ST_WAKE = 2'd3;

  // The last beat taken by cd_lan needs up to four cycles at x4, so the
  // transmitter is never turned off sooner than this after going idle.
  localparam [15:0] MIN_IDLE = 16'd8;
  localparam [2:0] DRAIN_CYCLES = 3'd4;
  localparam [15:0] COUNT_MAX = 16'hFFFF;

  reg     [      1:0] stby_state;
  reg     [     15:0] stby_idle_count;
  reg     [      2:0] stby_drain_count;
  reg                 stby_tx_on_q;
  reg                 stby_clk_en_q;
  reg                 stby_lanes_off_q;
  reg     [     15:0] stby_wake_total;
  reg     [     15:0] stby_wake_phy;
  reg                 stby_wake_req_seen;
  reg                 stby_wake_valid_q;
  reg     [     15:0] stby_wake_lat_q;
  wire                stby_all_idle;
  wire                stby_may_sleep;
  wire    [     15:0] stby_idle_limit;
  wire                stby_idle_done;
  wire                stby_wake_cause;
  reg     [LANES-1:0] stby_lane_ready;
  wire                stby_lanes_ready;
  integer             lane;

  assign stby_all_idle   = (&unit_idle) & ~rtx_pwr_tx_busy;
  assign stby_may_sleep  = stby_all_idle & trn_link_up & cfg_standby_en;
  assign stby_idle_limit = (cfg_idle_timer < MIN_IDLE) ? MIN_IDLE : cfg_idle_timer;
  assign stby_idle_done  = (stby_idle_count >= stby_idle_limit);
  assign stby_wake_cause = ~stby_may_sleep;

  // Every enabled lane back in P0 with its PLL locked
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      stby_lane_ready[lane] = ~lane_en[lane] |
          ((phy_pwr_ack[2*lane+:2] == CD_PHY_P0) & phy_pll_lock[lane]);
    end
  end

  assign stby_lanes_ready = &stby_lane_ready;

  // State
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      stby_state       <= ST_ON;
      stby_idle_count  <= 16'd0;
      stby_drain_count <= 3'd0;
      stby_tx_on_q     <= 1'b1;
      stby_clk_en_q    <= 1'b1;
      stby_lanes_off_q <= 1'b0;
    end else if (stby_hold) begin
      stby_state       <= ST_ON;
      stby_idle_count  <= 16'd0;
      stby_drain_count <= 3'd0;
      stby_tx_on_q     <= 1'b1;
      stby_clk_en_q    <= 1'b1;
      stby_lanes_off_q <= 1'b0;
    end else begin
      case (stby_state)
        ST_ON: begin
          if (!stby_may_sleep) begin
            stby_idle_count <= 16'd0;
          end else if (stby_idle_done && stby_narrow) begin
            stby_idle_count <= stby_idle_count;
          end else if (stby_idle_done) begin
            stby_idle_count <= 16'd0;
            stby_tx_on_q    <= 1'b0;
            stby_state      <= ST_DRAIN;
          end else begin
            stby_idle_count <= stby_idle_count + 16'd1;
          end
          stby_drain_count <= 3'd0;
        end

        // Lanes stay in P0 while cd_lan finishes; new work turns it back on
        ST_DRAIN: begin
          if (stby_wake_cause) begin
            stby_tx_on_q <= 1'b1;
            stby_state   <= ST_ON;
          end else if (stby_drain_count == DRAIN_CYCLES) begin
            stby_clk_en_q    <= 1'b0;
            stby_lanes_off_q <= 1'b1;
            stby_state       <= ST_OFF;
          end else begin
            stby_drain_count <= stby_drain_count + 3'd1;
          end
        end

        ST_OFF: begin
          if (stby_wake_cause) begin
            stby_clk_en_q    <= 1'b1;
            stby_lanes_off_q <= 1'b0;
            stby_state       <= ST_WAKE;
          end
        end

        default: begin
          if (stby_wake_req_seen && stby_lanes_ready) begin
            stby_tx_on_q <= 1'b1;
            stby_state   <= ST_ON;
          end
        end
      endcase
    end
  end

  // Wake latency: all cycles from the wake cause to the transmitter turning
  // on, less those in which the PHY had the P0 request and had not answered
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      stby_wake_total    <= 16'd0;
      stby_wake_phy      <= 16'd0;
      stby_wake_req_seen <= 1'b0;
      stby_wake_valid_q  <= 1'b0;
      stby_wake_lat_q    <= 16'd0;
    end else begin
      stby_wake_valid_q <= 1'b0;
      if (stby_state == ST_OFF) begin
        stby_wake_total    <= 16'd1;
        stby_wake_phy      <= 16'd0;
        stby_wake_req_seen <= 1'b0;
      end else if (stby_state == ST_WAKE) begin
        stby_wake_req_seen <= 1'b1;
        if (stby_wake_total != COUNT_MAX) begin
          stby_wake_total <= stby_wake_total + 16'd1;
        end
        if (stby_wake_req_seen && !stby_lanes_ready && stby_wake_phy != COUNT_MAX) begin
          stby_wake_phy <= stby_wake_phy + 16'd1;
        end
        if (stby_wake_req_seen && stby_lanes_ready) begin
          stby_wake_valid_q <= 1'b1;
          stby_wake_lat_q   <= stby_wake_total + 16'd1 - stby_wake_phy;
        end
      end
    end
  end

  assign stby_tx_on      = stby_tx_on_q;
  assign stby_clk_en     = stby_clk_en_q;
  assign stby_lanes_off  = stby_lanes_off_q;
  assign stby_active     = (stby_state != ST_ON);
  assign stby_due        = (stby_state == ST_ON) & stby_may_sleep & stby_idle_done & stby_narrow;
  assign stby_wake_valid = stby_wake_valid_q;
  assign stby_wake_lat   = stby_wake_lat_q;

endmodule
