// Lane power requests and the lanes-up report for cd_trn

module cd_pwr_lane #(
    parameter integer LANES = 18
) (
    input  wire               lclk,
    input  wire               lrst_n,
    input  wire [  LANES-1:0] lane_on,
    output wire [2*LANES-1:0] phy_pwr_req,
    input  wire [2*LANES-1:0] phy_pwr_ack,
    input  wire [  LANES-1:0] phy_pll_lock,
    output wire               lanes_up
);

  `include "cd_flit_defs.vh"

  reg     [2*LANES-1:0] lane_req_q;
  reg     [  LANES-1:0] lane_ready_q;
  reg                   lane_up_q;
  reg     [2*LANES-1:0] lane_req_next;
  reg     [  LANES-1:0] lane_ready_next;
  integer               lane;

  assign phy_pwr_req = lane_req_q;
  assign lanes_up    = lane_up_q;

  // Request P0 on enabled lanes and P1 elsewhere
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_req_next[2*lane+:2] = lane_on[lane] ? CD_PHY_P0 : CD_PHY_P1;
      lane_ready_next[lane]    = ~lane_on[lane] |
          ((phy_pwr_ack[2*lane+:2] == CD_PHY_P0) & phy_pll_lock[lane]);
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      lane_req_q   <= {LANES{CD_PHY_P1}};
      lane_ready_q <= {LANES{1'b0}};
      lane_up_q    <= 1'b0;
    end else begin
      lane_req_q   <= lane_req_next;
      lane_ready_q <= lane_ready_next;
      lane_up_q    <= (&lane_ready_q) & (|lane_on);
    end
  end

endmodule
