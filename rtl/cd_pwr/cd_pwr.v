// Power controller. cd_pwr_stby turns the transmitter, its lanes and its clock
// off while everything is idle (STANDBY), on the free-running lclk. SLEEP and
// OFF are negotiated with the partner by cd_pwr_qch on aclk and carried out in
// the link domain by cd_pwr_slp. Every crossing between the two halves is a
// cd_sync in this file.

module cd_pwr #(
    parameter integer LANES = 18,
    parameter integer MSG_W = 54
) (
    input  wire               aclk,
    input  wire               arst_n,
    input  wire               lclk,
    input  wire               lrst_n,
    input  wire               lnk_in_reset,
    input  wire               port_pwr_valid,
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
    output wire               pwr_trn_sleep,
    output wire               pwr_trn_wake,
    output wire               pwr_trn_hold,
    input  wire               trn_link_up,
    input  wire               cfg_retrain,
    input  wire               rtx_pwr_retrain,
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
    input  wire               rtx_pwr_flit_sent,
    input  wire               rtx_pwr_flit_acc,
    input  wire               pck_pwr_wlm,
    input  wire               rtx_pwr_new_ready,
    input  wire               rtx_pwr_lm_replay,
    input  wire               upk_pwr_wlm,
    input  wire [        8:0] pck_pwr_backlog,
    input  wire               trn_pwr_narrow,
    input  wire [        1:0] trn_pwr_tx_width,
    input  wire [        1:0] trn_pwr_rx_width,
    output wire [        1:0] pwr_trn_width,
    input  wire               sbd_pwr_valid,
    input  wire [  MSG_W-1:0] sbd_pwr_msg,
    output wire               pwr_sbd_ready,
    output wire               pwr_sbd_valid,
    output wire [  MSG_W-1:0] pwr_sbd_msg,
    input  wire               sbd_pwr_ready,
    input  wire               sbd_pwr_busy,
    input  wire               sbd_pwr_req_start,
    input  wire [        1:0] sbd_pwr_lost,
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

  `include "cd_flit_defs.vh"
  `include "cd_reg_defs.vh"

  localparam integer QUIET_W = 5;
  localparam [QUIET_W-1:0] QUIET_CYCLES = 5'd16;

  wire [6:0] pwr_idle_inputs;
  wire [5:0] pwr_tx_idle_inputs;
  wire [LANES-1:0] pwr_lane_on;
  wire [2*LANES-1:0] pwr_lane_req;
  wire pwr_lanes_off;
  wire pwr_lanes_settled;
  wire pwr_stby_tx_on;
  wire pwr_stby_clk_en;
  wire pwr_stby_active;
  wire pwr_stby_active_a;
  wire pwr_slp_busy;
  wire pwr_slp_tx_off;
  wire pwr_slp_deep;
  wire pwr_slp_asleep;
  wire pwr_slp_asleep_a;
  wire pwr_slp_req_l;
  wire pwr_slp_off_l;
  wire pwr_block_l;
  wire pwr_quiet_a;
  wire pwr_link_up_a;
  wire pwr_work_a;
  wire pwr_qch_block;
  wire pwr_qch_slp_req;
  wire pwr_qch_off;
  wire pwr_qch_override;
  wire pwr_qch_hold;
  wire pwr_qch_pwr_en;
  wire pwr_qch_trn_wake;
  wire pwr_qch_deep;
  wire pwr_qch_busy;
  wire pwr_qch_retrain;
  wire pwr_qch_rx_full;
  wire pwr_busy_l;
  wire pwr_qch_block_l;
  wire pwr_qch_busy_l;
  wire pwr_off_l;
  wire pwr_stby_due;
  wire pwr_width_settled;
  reg [QUIET_W-1:0] pwr_quiet_count;
  reg pwr_quiet_l;
  reg pwr_cfg_retrain_q;
  reg pwr_rtx_retrain_q;
  reg pwr_retrain_l;
  reg pwr_link_up_q;
  reg [1:0] pwr_rx_trained;
  reg pwr_rx_full_l;
  reg pwr_stby_active_l;
  reg pwr_trn_down_l;
  wire pwr_standby_en_l;
  wire pwr_trn_down_a;

  assign pwr_idle_inputs = {
    axs_pwr_idle, axm_pwr_idle, stm_pwr_idle, pck_pwr_idle, upk_pwr_idle, crd_pwr_idle, rtx_pwr_idle
  };

  // STANDBY looks at the transmit side only. Data waiting at our own output
  // ports (cd_upk and the receive half of cd_stm) sends nothing, and the
  // credits it frees later are a wake cause of their own. A valid at our own
  // request ports stands in for the transmit half of cd_stm, which reports
  // only together with its receive half, and it starts the wake a few cycles
  // before the work reaches cd_pck.
  assign pwr_tx_idle_inputs = {
    ~port_pwr_valid, axs_pwr_idle, axm_pwr_idle, pck_pwr_idle, crd_pwr_idle, rtx_pwr_idle
  };

  // No width change under way. With the policy's request x16 cd_trn goes to
  // its trained width, and narrow is clear once it is there and idle. With a
  // narrower request it must run at exactly that width. The LM flit itself
  // keeps cd_rtx busy until it is acknowledged.
  assign pwr_width_settled = ~trn_pwr_narrow | (trn_pwr_tx_width == pwr_trn_width);

  // Link domain quiet for the SLEEP and OFF handshake
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pwr_quiet_count <= {QUIET_W{1'b0}};
      pwr_quiet_l     <= 1'b0;
    end else begin
      if (!(&pwr_idle_inputs) || rtx_pwr_tx_busy || !trn_link_up || !pwr_width_settled) begin
        pwr_quiet_count <= {QUIET_W{1'b0}};
      end else if (pwr_quiet_count != QUIET_CYCLES) begin
        pwr_quiet_count <= pwr_quiet_count + 1'b1;
      end
      pwr_quiet_l <= (pwr_quiet_count == QUIET_CYCLES);
    end
  end

  // Retrains asked during a handshake. cd_trn holds them while pwr_busy_l
  // is set, and the handshake decides whether they end it.
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pwr_cfg_retrain_q <= 1'b0;
      pwr_rtx_retrain_q <= 1'b0;
      pwr_retrain_l     <= 1'b0;
    end else begin
      pwr_cfg_retrain_q <= cfg_retrain;
      pwr_rtx_retrain_q <= rtx_pwr_retrain;
      if (!pwr_busy_l) begin
        pwr_retrain_l <= 1'b0;
      end else if (trn_link_up && ((cfg_retrain && !pwr_cfg_retrain_q) ||
                                   (rtx_pwr_retrain && !pwr_rtx_retrain_q))) begin
        pwr_retrain_l <= 1'b1;
      end
    end
  end

  assign pwr_trn_hold = pwr_busy_l;

  // Receive width as trained, taken in the first cycle of ACTIVE, so that we
  // can tell when the partner's transmitter is narrowed
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pwr_link_up_q  <= 1'b0;
      pwr_rx_trained <= 2'b00;
      pwr_rx_full_l  <= 1'b0;
    end else begin
      pwr_link_up_q <= trn_link_up;
      if (trn_link_up && !pwr_link_up_q) begin
        pwr_rx_trained <= trn_pwr_rx_width;
      end
      pwr_rx_full_l <= pwr_link_up_q & (trn_pwr_rx_width == pwr_rx_trained);
    end
  end

  // Reports for aclk, each from a flop so that no decode glitches into a
  // synchronizer. cd_trn asks for no lane only in DOWN.
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pwr_stby_active_l <= 1'b0;
      pwr_trn_down_l    <= 1'b1;
    end else begin
      pwr_stby_active_l <= pwr_stby_active;
      pwr_trn_down_l    <= ~(|trn_pwr_lane_en);
    end
  end

  cd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_standby_en_sync (
      .clk  (lclk),
      .rst_n(lrst_n),
      .d    (cfg_standby_en),
      .q    (pwr_standby_en_l)
  );

  // Transmit STANDBY
  cd_pwr_stby #(
      .LANES (LANES),
      .IDLE_N(6)
  ) u_stby (
      .lclk           (lclk),
      .lrst_n         (lrst_n),
      .stby_hold      (pwr_slp_req_l | pwr_slp_busy),
      .trn_link_up    (trn_link_up),
      .cfg_standby_en (pwr_standby_en_l),
      .cfg_idle_timer (cfg_idle_timer),
      .unit_idle      (pwr_tx_idle_inputs),
      .rtx_pwr_tx_busy(rtx_pwr_tx_busy),
      .stby_narrow    (trn_pwr_narrow),
      .lane_en        (trn_pwr_lane_en),
      .phy_pwr_ack    (phy_pwr_ack),
      .phy_pll_lock   (phy_pll_lock),
      .stby_tx_on     (pwr_stby_tx_on),
      .stby_clk_en    (pwr_stby_clk_en),
      .stby_lanes_off (pwr_lanes_off),
      .stby_active    (pwr_stby_active),
      .stby_due       (pwr_stby_due),
      .stby_wake_valid(pwr_reg_wake_valid),
      .stby_wake_lat  (pwr_reg_wake_lat)
  );

  // Width policy
  cd_pwr_wpol u_wpol (
      .lclk             (lclk),
      .lrst_n           (lrst_n),
      .wpol_en          (cfg_wpol_en),
      .wpol_link_up     (trn_link_up),
      .wpol_hold        (pwr_busy_l),
      .wpol_window      (cfg_wpol_window),
      .wpol_thr         (cfg_wpol_thr),
      .wpol_busy        (~(&pwr_idle_inputs) | rtx_pwr_tx_busy),
      .wpol_idle_timer  (cfg_idle_timer),
      .wpol_tx_flit     (rtx_pwr_flit_sent),
      .wpol_rx_flit     (rtx_pwr_flit_acc),
      .wpol_tx_lm       (pck_pwr_wlm & rtx_pwr_new_ready),
      .wpol_tx_lm_replay(rtx_pwr_lm_replay),
      .wpol_rx_lm       (upk_pwr_wlm),
      .wpol_backlog     (pck_pwr_backlog),
      .wpol_stby_due    (pwr_stby_due),
      .wpol_width       (pwr_trn_width)
  );

  // SLEEP and OFF in the link domain
  cd_pwr_slp u_slp (
      .lclk         (lclk),
      .lrst_n       (lrst_n),
      .slp_req      (pwr_slp_req_l),
      .lanes_settled(pwr_lanes_settled),
      .slp_busy     (pwr_slp_busy),
      .slp_tx_off   (pwr_slp_tx_off),
      .slp_trn_sleep(pwr_trn_sleep),
      .slp_deep     (pwr_slp_deep),
      .slp_clk_en   (pwr_core_clk_en),
      .slp_asleep   (pwr_slp_asleep)
  );

  assign pwr_lane_on   = trn_pwr_lane_en & {LANES{~pwr_lanes_off}};
  assign pwr_tx_clk_en = pwr_stby_clk_en;
  assign pwr_rtx_tx_on = pwr_stby_tx_on & ~pwr_slp_tx_off;

  // Lanes
  cd_pwr_lane #(
      .LANES(LANES)
  ) u_lane (
      .lclk          (lclk),
      .lrst_n        (lrst_n),
      .lane_on       (pwr_lane_on),
      .lane_deep     (pwr_slp_deep),
      .lane_deep_code(pwr_slp_off_l ? CD_PHY_P3 : CD_PHY_P2),
      .phy_pwr_req   (pwr_lane_req),
      .phy_pwr_ack   (phy_pwr_ack),
      .phy_pll_lock  (phy_pll_lock),
      .lanes_up      (pwr_trn_lanes_up),
      .lanes_settled (pwr_lanes_settled)
  );

  // In OFF the link domain, and the lane requests with it, are held in reset,
  // so P3 comes from an aclk flop. The request is already P3 when the mux
  // switches, and it goes back to P1 on release, so one bit changes.
  assign phy_pwr_req = pwr_qch_override ? {LANES{CD_PHY_P3}} : pwr_lane_req;

  // Q-Channel and partner handshake
  cd_pwr_qch #(
      .MSG_W(MSG_W)
  ) u_qch (
      .aclk            (aclk),
      .arst_n          (arst_n),
      .qreqn           (qreqn),
      .qacceptn        (qacceptn),
      .qdeny           (qdeny),
      .qactive         (qactive),
      .qch_quiet       (pwr_quiet_a),
      .qch_link_up     (pwr_link_up_a),
      .qch_asleep      (pwr_slp_asleep_a),
      .qch_work        (pwr_work_a),
      .qch_retrain     (pwr_qch_retrain),
      .qch_rx_full     (pwr_qch_rx_full),
      .qch_trn_down    (pwr_trn_down_a),
      .lnk_in_reset    (lnk_in_reset),
      .cfg_qstate      (cfg_qstate),
      .cfg_qaccept_to  (cfg_qaccept_to),
      .cfg_qactive_idle(cfg_qactive_idle),
      .rx_valid        (sbd_pwr_valid),
      .rx_msg          (sbd_pwr_msg),
      .rx_ready        (pwr_sbd_ready),
      .tx_valid        (pwr_sbd_valid),
      .tx_msg          (pwr_sbd_msg),
      .tx_ready        (sbd_pwr_ready),
      .tx_pending      (sbd_pwr_busy),
      .tx_req_start    (sbd_pwr_req_start),
      .rx_lost         (sbd_pwr_lost),
      .qch_block       (pwr_qch_block),
      .qch_slp_req     (pwr_qch_slp_req),
      .qch_off         (pwr_qch_off),
      .qch_override    (pwr_qch_override),
      .qch_hold        (pwr_qch_hold),
      .qch_pwr_en      (pwr_qch_pwr_en),
      .qch_trn_wake    (pwr_qch_trn_wake),
      .qch_deep        (pwr_qch_deep),
      .qch_busy        (pwr_qch_busy)
  );

  assign pwr_lnk_hold = pwr_qch_hold;
  assign link_pwr_en  = pwr_qch_pwr_en;

  // Crossings into lclk. The OFF flag is set well before the request rises.
  cd_sync #(
      .WIDTH      (5),
      .RESET_VALUE(5'b00000)
  ) u_to_lclk (
      .clk  (lclk),
      .rst_n(lrst_n),
      .d    ({pwr_qch_slp_req, pwr_qch_off, pwr_qch_block, pwr_qch_trn_wake, pwr_qch_busy}),
      .q    ({pwr_slp_req_l, pwr_slp_off_l, pwr_qch_block_l, pwr_trn_wake, pwr_qch_busy_l})
  );

  // The block and the hold above read 0 for two cycles after any release of
  // the link-domain reset, which is right after lrst_n alone but opens the
  // ports at an OFF exit. The aclk side keeps the P3 override from before the
  // link domain powers down until after its reset is released, so we carry
  // it on a synchronizer reset by arst_n only and close the ports with it.
  // This synchronizer must stay powered in OFF.
  cd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_off_to_lclk (
      .clk  (lclk),
      .rst_n(arst_n),
      .d    (pwr_qch_override),
      .q    (pwr_off_l)
  );

  assign pwr_block_l    = pwr_qch_block_l | pwr_off_l;
  assign pwr_busy_l     = pwr_qch_busy_l | pwr_off_l;
  assign pwr_port_block = pwr_block_l;

  // Crossings into aclk. The link-domain reports are ignored while that
  // domain is in reset. The port valids go in unregistered, because the SoC
  // may stop lclk while we sleep and work must still raise QACTIVE. Each
  // valid is a flop of the SoC's master, so their OR never shows the
  // synchronizer a false 1, and while we sleep a valid stays up.
  wire pwr_stby_active_s;
  wire pwr_quiet_s;
  wire pwr_link_up_s;
  wire pwr_slp_asleep_s;
  wire pwr_retrain_s;
  wire pwr_rx_full_s;
  wire pwr_trn_down_s;

  cd_sync #(
      .WIDTH      (5),
      .RESET_VALUE(5'b00000)
  ) u_to_aclk (
      .clk  (aclk),
      .rst_n(arst_n),
      .d    ({pwr_stby_active_l, pwr_quiet_l, pwr_link_up_q, pwr_slp_asleep, port_pwr_valid}),
      .q    ({pwr_stby_active_s, pwr_quiet_s, pwr_link_up_s, pwr_slp_asleep_s, pwr_work_a})
  );

  cd_sync #(
      .WIDTH      (3),
      .RESET_VALUE(3'b001)
  ) u_handshake_to_aclk (
      .clk  (aclk),
      .rst_n(arst_n),
      .d    ({pwr_retrain_l, pwr_rx_full_l, pwr_trn_down_l}),
      .q    ({pwr_retrain_s, pwr_rx_full_s, pwr_trn_down_s})
  );

  assign pwr_stby_active_a = pwr_stby_active_s & ~lnk_in_reset;
  assign pwr_quiet_a = pwr_quiet_s & ~lnk_in_reset;
  assign pwr_link_up_a = pwr_link_up_s & ~lnk_in_reset;
  assign pwr_slp_asleep_a = pwr_slp_asleep_s & ~lnk_in_reset;
  assign pwr_qch_retrain = pwr_retrain_s & ~lnk_in_reset;
  assign pwr_qch_rx_full = pwr_rx_full_s & ~lnk_in_reset;
  assign pwr_trn_down_a = pwr_trn_down_s | lnk_in_reset;

  // Reported state on aclk
  assign pwr_reg_pstate = pwr_qch_deep ? (pwr_qch_off ? CD_PST_OFF : CD_PST_SLEEP) :
      pwr_slp_asleep_a ? CD_PST_SLEEP : (pwr_stby_active_a ? CD_PST_STANDBY : CD_PST_ACTIVE);

endmodule
