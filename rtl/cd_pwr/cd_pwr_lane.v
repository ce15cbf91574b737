// Lane power requests and the lane status reports for cd_trn and cd_pwr_slp

module cd_pwr_lane #(
    parameter integer LANES = 18
) (
    input  wire               lclk,
    input  wire               lrst_n,
    input  wire [  LANES-1:0] lane_on,
    input  wire               lane_deep,
    input  wire [        1:0] lane_deep_code,
    output wire [2*LANES-1:0] phy_pwr_req,
    input  wire [2*LANES-1:0] phy_pwr_ack,
    input  wire [  LANES-1:0] phy_pll_lock,
    output wire               lanes_up,
    output wire               lanes_settled
);

  `include "cd_flit_defs.vh"

  reg     [2*LANES-1:0] lane_req_q;
  reg     [  LANES-1:0] lane_ready_q;
  reg                   lane_up_q;
  reg     [  LANES-1:0] lane_done_q;
  reg                   lane_settled_q;
  reg     [2*LANES-1:0] lane_req_next;
  reg     [  LANES-1:0] lane_ready_next;
  reg     [  LANES-1:0] lane_done_next;
  integer               lane;

  assign phy_pwr_req   = lane_req_q;
  assign lanes_up      = lane_up_q;
  assign lanes_settled = lane_settled_q;

  // P2 or P3 on every lane while the link sleeps, else P0 on enabled lanes
  // and P1 elsewhere
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane_deep) begin
        lane_req_next[2*lane+:2] = lane_deep_code;
      end else begin
        lane_req_next[2*lane+:2] = lane_on[lane] ? CD_PHY_P0 : CD_PHY_P1;
      end
      lane_ready_next[lane] = ~lane_on[lane] |
          ((phy_pwr_ack[2*lane+:2] == CD_PHY_P0) & phy_pll_lock[lane]);
      lane_done_next[lane] = (phy_pwr_ack[2*lane+:2] == lane_req_q[2*lane+:2]) &
          ((lane_req_q[2*lane+:2] != CD_PHY_P0) | phy_pll_lock[lane]);
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      lane_req_q     <= {LANES{CD_PHY_P1}};
      lane_ready_q   <= {LANES{1'b0}};
      lane_up_q      <= 1'b0;
      lane_done_q    <= {LANES{1'b0}};
      lane_settled_q <= 1'b0;
    end else begin
      lane_req_q     <= lane_req_next;
      lane_ready_q   <= lane_ready_next;
      lane_up_q      <= (&lane_ready_q) & (|lane_on) & ~lane_deep;
      lane_done_q    <= lane_done_next;
      lane_settled_q <= &lane_done_q;
    end
  end

endmodule
