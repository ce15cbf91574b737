// One die: cd_trn with a model of its lanes, its lane power and its partner's
// transmitter as seen by the local receiver

module tb_cd_trn_die (
    input  logic        lclk,
    input  logic        lrst_n,
    input  logic [ 2:0] far_tx_mode,
    output logic [ 2:0] tx_mode,
    input  logic        sbd_trn_valid,
    input  logic [53:0] sbd_trn_msg,
    output logic        trn_sbd_valid,
    output logic [53:0] trn_sbd_msg,
    input  logic        sbd_trn_ready,
    input  logic        power_off,
    input  logic        sleep,
    input  logic        rtx_retrain,
    input  logic        cfg_auto_train,
    input  logic        cfg_train,
    input  logic        cfg_retrain,
    input  logic        cfg_disable,
    input  logic        fec_en,
    input  logic [ 1:0] cfg_width,
    input  logic        cfg_spare_en,
    input  logic [17:0] dead_tx,
    input  logic [17:0] far_lane_live,
    input  logic        far_reversed,
    output logic [17:0] lane_live,
    output logic [17:0] lane_en,
    output logic [79:0] tx_map,
    output logic        fec_on,
    output logic        link_up,
    output logic        link_init,
    output logic [ 2:0] lstate,
    output logic [ 1:0] tx_width,
    output logic [ 1:0] rx_width
);

  localparam int LANES = 18;
  localparam logic [2:0] M_QUIET = 3'd0;
  localparam logic [2:0] M_ALIGN = 3'd1;
  localparam logic [2:0] M_LTEST = 3'd2;
  localparam logic [2:0] M_MARKER = 3'd3;
  localparam logic [2:0] M_DATA = 3'd4;
  localparam int PLL_CYCLES = 60;
  localparam int ALIGN_CYCLES = 24;
  localparam int LTEST_CYCLES = 300;
  localparam int DESKEW_CYCLES = 20;
  localparam int SYNC_CYCLES = 4;

  logic [        2:0] rx_mode;
  logic [       79:0] rx_map;
  logic [        1:0] tx_run_width;
  logic               lanes_up;
  logic [  LANES-1:0] lane_ready_q;
  logic [  LANES-1:0] align_ok;
  logic [LANES*5-1:0] align_id;
  logic               ltest_done;
  logic               deskew_ok;
  logic               sync_ok;
  logic               trn_sbd_ready;
  logic               link_lost;
  logic [  LANES-1:0] good;
  logic [       79:0] reg_rx_map;
  logic               reversed;
  logic               retrain_evt;
  int                 pll_count   [LANES];
  int                 align_count [LANES];
  int                 ltest_count;
  int                 deskew_count;
  int                 sync_count;

  // Lane power per transmit lane: P0 and a locked PLL a while after the lane
  // is enabled. lanes_up lags the lanes by two registers, as in cd_pwr_lane.
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      for (int l = 0; l < LANES; l++) pll_count[l] <= 0;
      lane_ready_q <= '0;
      lanes_up     <= 1'b0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (power_off || !lane_en[l]) pll_count[l] <= 0;
        else if (pll_count[l] < PLL_CYCLES) pll_count[l] <= pll_count[l] + 1;
        lane_ready_q[l] <= !lane_en[l] || (pll_count[l] >= PLL_CYCLES && !power_off);
      end
      lanes_up <= (&lane_ready_q) && (lane_en != '0) && !power_off;
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_live[l] = lrst_n && lane_en[l] && !power_off && (pll_count[l] >= PLL_CYCLES) &&
          !dead_tx[l];
    end
  end

  // Receive lane l carries far lane l, or far lane 17 - l when reversed. It
  // locks once the far lane is live and both ends have left QUIET.
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      for (int l = 0; l < LANES; l++) align_count[l] <= 0;
      ltest_count  <= 0;
      deskew_count <= 0;
      sync_count   <= 0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        int far;
        far = far_reversed ? LANES - 1 - l : l;
        align_count[l] <= (!power_off && far_lane_live[far] && rx_mode != M_QUIET &&
                           far_tx_mode != M_QUIET) ? align_count[l] + 1 : 0;
      end
      ltest_count <= (rx_mode == M_LTEST && far_tx_mode == M_LTEST) ? ltest_count + 1 : 0;
      deskew_count <= (rx_mode inside {M_MARKER, M_DATA} && far_tx_mode inside {M_MARKER, M_DATA}) ?
          deskew_count + 1 : 0;
      sync_count <= (rx_mode == M_DATA && far_tx_mode == M_DATA) ? sync_count + 1 : 0;
    end
  end

  assign ltest_done = (ltest_count > LTEST_CYCLES);
  assign deskew_ok  = (deskew_count > DESKEW_CYCLES);
  assign sync_ok    = (sync_count > SYNC_CYCLES);

  generate
    for (genvar l = 0; l < LANES; l++) begin : g_id
      assign align_ok[l] = (align_count[l] > ALIGN_CYCLES);
      assign align_id[5*l+:5] = far_reversed ? 5'(LANES - 1 - l) : 5'(l);
    end
  endgenerate

  cd_trn u_trn (
      .lclk                (lclk),
      .lrst_n              (lrst_n),
      .trn_lan_tx_mode     (tx_mode),
      .trn_lan_rx_mode     (rx_mode),
      .trn_lan_tx_map      (tx_map),
      .trn_lan_rx_map      (rx_map),
      .trn_lan_tx_width    (tx_width),
      .trn_lan_tx_run_width(tx_run_width),
      .trn_lan_rx_width    (rx_width),
      .lan_trn_align_ok    (align_ok),
      .lan_trn_align_id    (align_id),
      .lan_trn_ltest_ok    ({LANES{1'b1}}),
      .lan_trn_ltest_done  (ltest_done),
      .lan_trn_deskew_ok   (deskew_ok),
      .lan_trn_sync_ok     (sync_ok),
      .sbd_trn_valid       (sbd_trn_valid),
      .sbd_trn_msg         (sbd_trn_msg),
      .trn_sbd_ready       (trn_sbd_ready),
      .trn_sbd_valid       (trn_sbd_valid),
      .trn_sbd_msg         (trn_sbd_msg),
      .sbd_trn_ready       (sbd_trn_ready),
      .trn_pwr_lane_en     (lane_en),
      .pwr_trn_lanes_up    (lanes_up),
      .pwr_trn_sleep       (sleep),
      .pwr_trn_wake        (1'b0),
      .pwr_trn_hold        (1'b0),
      .trn_link_up         (link_up),
      .trn_link_init       (link_init),
      .trn_link_lost       (link_lost),
      .rtx_trn_retrain     (rtx_retrain),
      .upk_trn_fatal_err   (1'b0),
      .pwr_trn_width       (2'd0),
      .trn_pwr_narrow      (),
      .trn_pck_wlm_valid   (),
      .trn_pck_wlm_data    (),
      .pck_trn_wlm_ready   (1'b1),
      .upk_trn_wlm_valid   (1'b0),
      .upk_trn_wlm_width   (2'd0),
      .upk_trn_wlm_epoch   (8'd0),
      .rtx_trn_wlm_done    (1'b0),
      .cfg_width           (cfg_width),
      .cfg_spare_en        (cfg_spare_en),
      .cfg_auto_train      (cfg_auto_train),
      .cfg_train           (cfg_train),
      .cfg_retrain         (cfg_retrain),
      .cfg_disable         (cfg_disable),
      .reg_trn_fec_en      (fec_en),
      .trn_fec_on          (fec_on),
      .trn_reg_lstate      (lstate),
      .trn_reg_tx_width    (),
      .trn_reg_rx_width    (),
      .trn_reg_good        (good),
      .trn_reg_rx_map      (reg_rx_map),
      .trn_reg_reversed    (reversed),
      .trn_reg_retrain     (retrain_evt)
  );

endmodule
