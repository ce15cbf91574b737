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
  logic [       79:0] tx_map;
  logic [       79:0] rx_map;
  logic [        1:0] tx_run_width;
  logic [  LANES-1:0] lane_en;
  logic               lanes_up;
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
  int                 pll_count;
  int                 align_count;
  int                 ltest_count;
  int                 deskew_count;
  int                 sync_count;

  // Lane power: the PLL locks a while after the lanes are enabled
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pll_count <= 0;
      lanes_up  <= 1'b0;
    end else if (power_off || (lane_en == '0)) begin
      pll_count <= 0;
      lanes_up  <= 1'b0;
    end else begin
      if (pll_count < PLL_CYCLES) pll_count <= pll_count + 1;
      lanes_up <= (pll_count >= PLL_CYCLES);
    end
  end

  // Receiver conditions from the local receive mode and the partner's transmit mode
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      align_count  <= 0;
      ltest_count  <= 0;
      deskew_count <= 0;
      sync_count   <= 0;
    end else begin
      align_count <= (lanes_up && rx_mode != M_QUIET && far_tx_mode != M_QUIET) ? align_count + 1 : 0;
      ltest_count <= (rx_mode == M_LTEST && far_tx_mode == M_LTEST) ? ltest_count + 1 : 0;
      deskew_count <= (rx_mode inside {M_MARKER, M_DATA} && far_tx_mode inside {M_MARKER, M_DATA}) ?
          deskew_count + 1 : 0;
      sync_count <= (rx_mode == M_DATA && far_tx_mode == M_DATA) ? sync_count + 1 : 0;
    end
  end

  assign align_ok   = (align_count > ALIGN_CYCLES) ? {LANES{1'b1}} : '0;
  assign ltest_done = (ltest_count > LTEST_CYCLES);
  assign deskew_ok  = (deskew_count > DESKEW_CYCLES);
  assign sync_ok    = (sync_count > SYNC_CYCLES);

  generate
    for (genvar l = 0; l < LANES; l++) begin : g_id
      assign align_id[5*l+:5] = 5'(l);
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
      .cfg_width           (2'd0),
      .cfg_spare_en        (1'b1),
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
