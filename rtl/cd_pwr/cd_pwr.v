// Power controller. This version has ACTIVE and transmit STANDBY: enabled
// lanes are asked for P0 and the others for P1, and cd_pwr_stby turns the
// transmitter, its lanes and its clock off while everything is idle. SLEEP
// and OFF are not built, so the Q-Channel denies every request, and a PWR_REQ
// from the partner is answered with PWR_DENY so that its own request is denied
// at once instead of after a timeout.

module cd_pwr #(
    parameter integer LANES = 18,
    parameter integer MSG_W = 54
) (
    input  wire               aclk,
    input  wire               arst_n,
    input  wire               lclk,
    input  wire               lrst_n,
    input  wire               lnk_in_reset,
    input  wire               qreqn,
    output wire               qacceptn,
    output wire               qdeny,
    output wire               qactive,
    output wire [2*LANES-1:0] phy_pwr_req,
    input  wire [2*LANES-1:0] phy_pwr_ack,
    input  wire [  LANES-1:0] phy_pll_lock,
    output wire               pwr_core_clk_en,
    output wire               pwr_tx_clk_en,
    output wire               pwr_lnk_hold,
    output wire               link_pwr_en,
    input  wire [  LANES-1:0] trn_pwr_lane_en,
    output wire               pwr_trn_lanes_up,
    input  wire               trn_link_up,
    output wire               pwr_rtx_tx_on,
    input  wire               rtx_pwr_tx_busy,
    output wire               pwr_port_block,
    input  wire               axs_pwr_idle,
    input  wire               axm_pwr_idle,
    input  wire               stm_pwr_idle,
    input  wire               pck_pwr_idle,
    input  wire               upk_pwr_idle,
    input  wire               crd_pwr_idle,
    input  wire               rtx_pwr_idle,
    input  wire               sbd_pwr_valid,
    input  wire [  MSG_W-1:0] sbd_pwr_msg,
    output wire               pwr_sbd_ready,
    output wire               pwr_sbd_valid,
    output wire [  MSG_W-1:0] pwr_sbd_msg,
    input  wire               sbd_pwr_ready,
    input  wire               cfg_wpol_en,
    input  wire [       15:0] cfg_idle_timer,
    input  wire [       15:0] cfg_wpol_window,
    input  wire [       31:0] cfg_wpol_thr,
    input  wire [        1:0] cfg_qstate,
    input  wire               cfg_standby_en,
    input  wire [       15:0] cfg_qaccept_to,
    input  wire [       15:0] cfg_qactive_idle,
    output wire [        1:0] pwr_reg_pstate,
    output wire               pwr_reg_wake_valid,
    output wire [       15:0] pwr_reg_wake_lat
);

  `include "cd_msg_defs.vh"
  `include "cd_reg_defs.vh"

  localparam integer OP_W = 6;
  localparam integer PAY_W = MSG_W - OP_W;
  localparam integer TARGET_W = 2;

  // verilator lint_off UNUSEDSIGNAL
  // SLEEP, OFF and the width policy are not built yet, so their configuration
  // is not read.
  wire [129:0] pwr_cfg_unused;
  // verilator lint_on UNUSEDSIGNAL

  wire [6:0] pwr_idle_inputs;
  wire [LANES-1:0] pwr_lane_on;
  wire pwr_lanes_off;
  wire pwr_stby_tx_on;
  wire pwr_stby_clk_en;
  wire pwr_stby_active;
  wire pwr_stby_active_a;
  reg pwr_clk_en_q;
  reg pwr_deny_valid;
  reg [TARGET_W-1:0] pwr_deny_target;
  reg pwr_link_en_q;
  wire pwr_rx_take;
  wire pwr_rx_req;

  assign pwr_idle_inputs = {
    axs_pwr_idle, axm_pwr_idle, stm_pwr_idle, pck_pwr_idle, upk_pwr_idle, crd_pwr_idle, rtx_pwr_idle
  };
  assign pwr_cfg_unused = {
    cfg_wpol_en,
    cfg_wpol_window,
    cfg_wpol_thr,
    cfg_qstate,
    cfg_qaccept_to,
    cfg_qactive_idle,
    lnk_in_reset,
    sbd_pwr_msg[PAY_W-1:TARGET_W]
  };

  // Transmit STANDBY
  cd_pwr_stby #(
      .LANES (LANES),
      .IDLE_N(7)
  ) u_stby (
      .lclk           (lclk),
      .lrst_n         (lrst_n),
      .trn_link_up    (trn_link_up),
      .cfg_standby_en (cfg_standby_en),
      .cfg_idle_timer (cfg_idle_timer),
      .unit_idle      (pwr_idle_inputs),
      .rtx_pwr_tx_busy(rtx_pwr_tx_busy),
      .lane_en        (trn_pwr_lane_en),
      .phy_pwr_ack    (phy_pwr_ack),
      .phy_pll_lock   (phy_pll_lock),
      .stby_tx_on     (pwr_stby_tx_on),
      .stby_clk_en    (pwr_stby_clk_en),
      .stby_lanes_off (pwr_lanes_off),
      .stby_active    (pwr_stby_active),
      .stby_wake_valid(pwr_reg_wake_valid),
      .stby_wake_lat  (pwr_reg_wake_lat)
  );

  assign pwr_lane_on = trn_pwr_lane_en & {LANES{~pwr_lanes_off}};

  // Lanes
  cd_pwr_lane #(
      .LANES(LANES)
  ) u_lane (
      .lclk        (lclk),
      .lrst_n      (lrst_n),
      .lane_on     (pwr_lane_on),
      .phy_pwr_req (phy_pwr_req),
      .phy_pwr_ack (phy_pwr_ack),
      .phy_pll_lock(phy_pll_lock),
      .lanes_up    (pwr_trn_lanes_up)
  );

  // Clock enables and transmitter on, link domain
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pwr_clk_en_q <= 1'b1;
    end else begin
      pwr_clk_en_q <= 1'b1;
    end
  end

  assign pwr_core_clk_en = pwr_clk_en_q;
  assign pwr_tx_clk_en   = pwr_stby_clk_en;
  assign pwr_rtx_tx_on   = pwr_stby_tx_on;
  assign pwr_port_block  = 1'b0;

  // Link domain power, auxiliary domain
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      pwr_link_en_q <= 1'b1;
    end else begin
      pwr_link_en_q <= 1'b1;
    end
  end

  assign link_pwr_en  = pwr_link_en_q;
  assign pwr_lnk_hold = 1'b0;

  // Q-Channel
  cd_pwr_qch u_qch (
      .aclk    (aclk),
      .arst_n  (arst_n),
      .qreqn   (qreqn),
      .qacceptn(qacceptn),
      .qdeny   (qdeny),
      .qactive (qactive)
  );

  // Partner power requests are denied
  assign pwr_sbd_ready = ~pwr_deny_valid;
  assign pwr_rx_take   = sbd_pwr_valid & ~pwr_deny_valid;
  assign pwr_rx_req    = pwr_rx_take & (sbd_pwr_msg[MSG_W-1-:OP_W] == CD_SB_PWR_REQ);

  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      pwr_deny_valid  <= 1'b0;
      pwr_deny_target <= {TARGET_W{1'b0}};
    end else if (pwr_rx_req) begin
      pwr_deny_valid  <= 1'b1;
      pwr_deny_target <= sbd_pwr_msg[TARGET_W-1:0];
    end else if (sbd_pwr_ready) begin
      pwr_deny_valid <= 1'b0;
    end
  end

  assign pwr_sbd_valid = pwr_deny_valid;
  assign pwr_sbd_msg   = {CD_SB_PWR_DENY, {(PAY_W - TARGET_W) {1'b0}}, pwr_deny_target};

  // Reported state on aclk
  cd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_stby_sync (
      .clk  (aclk),
      .rst_n(arst_n),
      .d    (pwr_stby_active),
      .q    (pwr_stby_active_a)
  );

  assign pwr_reg_pstate = pwr_stby_active_a ? CD_PST_STANDBY : CD_PST_ACTIVE;

endmodule
