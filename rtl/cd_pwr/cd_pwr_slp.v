// Link-domain side of SLEEP and OFF on the free-running lclk. On a request
// from the aclk controller we stop the transmitter, let cd_lan drain, park
// cd_trn in SLEEP, take every lane to P2 (or P3 for OFF) and close the core
// clock gate. When the request drops, the clock, the lanes and cd_trn are
// released together and cd_trn retrains on its own.

module cd_pwr_slp (
    input  wire lclk,
    input  wire lrst_n,
    input  wire slp_req,
    input  wire lanes_settled,
    output wire slp_busy,
    output wire slp_tx_off,
    output wire slp_trn_sleep,
    output wire slp_deep,
    output wire slp_clk_en,
    output wire slp_asleep
);

  localparam [2:0] ST_RUN = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_PARK = 3'd2;
  localparam [2:0] ST_LANES = 3'd3;
  localparam [2:0] ST_DOWN = 3'd4;

  // cd_lan needs up to four cycles for its last beat at x4, and cd_trn one
  // cycle to take SLEEP. The lane status lags the request by two cycles.
  localparam [3:0] DRAIN_CYCLES = 4'd8;
  localparam [3:0] PARK_CYCLES = 4'd4;
  localparam [3:0] LANE_MIN_CYCLES = 4'd3;

  reg [2:0] slp_state;
  reg [3:0] slp_count;
  reg       slp_tx_off_q;
  reg       slp_trn_sleep_q;
  reg       slp_deep_q;
  reg       slp_clk_en_q;
  reg       slp_asleep_q;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      slp_state       <= ST_RUN;
      slp_count       <= 4'd0;
      slp_tx_off_q    <= 1'b0;
      slp_trn_sleep_q <= 1'b0;
      slp_deep_q      <= 1'b0;
      slp_clk_en_q    <= 1'b1;
      slp_asleep_q    <= 1'b0;
    end else if (!slp_req) begin
      slp_state       <= ST_RUN;
      slp_count       <= 4'd0;
      slp_tx_off_q    <= 1'b0;
      slp_trn_sleep_q <= 1'b0;
      slp_deep_q      <= 1'b0;
      slp_clk_en_q    <= 1'b1;
      slp_asleep_q    <= 1'b0;
    end else begin
      case (slp_state)
        ST_RUN: begin
          slp_tx_off_q <= 1'b1;
          slp_count    <= 4'd0;
          slp_state    <= ST_DRAIN;
        end

        ST_DRAIN: begin
          slp_count <= slp_count + 4'd1;
          if (slp_count == DRAIN_CYCLES) begin
            slp_trn_sleep_q <= 1'b1;
            slp_count       <= 4'd0;
            slp_state       <= ST_PARK;
          end
        end

        ST_PARK: begin
          slp_count <= slp_count + 4'd1;
          if (slp_count == PARK_CYCLES) begin
            slp_deep_q <= 1'b1;
            slp_count  <= 4'd0;
            slp_state  <= ST_LANES;
          end
        end

        ST_LANES: begin
          if (slp_count != LANE_MIN_CYCLES) begin
            slp_count <= slp_count + 4'd1;
          end else if (lanes_settled) begin
            slp_clk_en_q <= 1'b0;
            slp_asleep_q <= 1'b1;
            slp_state    <= ST_DOWN;
          end
        end

        default: begin
        end
      endcase
    end
  end

  assign slp_busy      = (slp_state != ST_RUN);
  assign slp_tx_off    = slp_tx_off_q;
  assign slp_trn_sleep = slp_trn_sleep_q;
  assign slp_deep      = slp_deep_q;
  assign slp_clk_en    = slp_clk_en_q;
  assign slp_asleep    = slp_asleep_q;

endmodule
