// One die's lane and training units with behavioural power and sideband ends

module tb_cd_lan_die #(
    parameter int PLL_CYCLES = 300
) (
    input  logic         lclk,
    input  logic         lrst_n,
    input  logic         tx_clk_en,
    input  logic         tx_on,
    input  logic         sleep,
    input  logic         tag_force,
    input  logic [  1:0] tag_width,
    input  logic         run_force,
    input  logic [  1:0] run_width,
    input  logic         wlm_valid,
    input  logic [  1:0] wlm_width,
    output logic [575:0] phy_tx_data,
    input  logic [575:0] phy_rx_data,
    input  logic [ 17:0] phy_rx_eidle,
    input  logic         rtx_lan_valid,
    input  logic [511:0] rtx_lan_data,
    output logic         lan_rtx_ready,
    output logic         lan_rtx_valid,
    output logic [511:0] lan_rtx_data,
    input  logic         sbd_trn_valid,
    input  logic [ 53:0] sbd_trn_msg,
    output logic         trn_sbd_ready,
    output logic         trn_sbd_valid,
    output logic [ 53:0] trn_sbd_msg,
    input  logic         sbd_trn_ready,
    input  logic [  1:0] cfg_width,
    input  logic         cfg_spare_en,
    input  logic         cfg_auto_train,
    input  logic         cfg_train,
    input  logic         cfg_retrain,
    input  logic         cfg_disable,
    input  logic         fec_en,
    input  logic [  3:0] lt_thresh,
    output logic         trn_link_up,
    output logic         trn_link_init,
    output logic [  2:0] tx_mode,
    output logic [  2:0] rx_mode,
    output logic [ 79:0] tx_map,
    output logic [ 79:0] rx_map,
    output logic [  1:0] tx_width,
    output logic [  1:0] rx_width,
    output logic [  2:0] lstate,
    output logic [ 17:0] good,
    output logic         reversed,
    output logic         retrain_evt,
    output logic [ 17:0] lane_err,
    output logic         deskew_ok,
    output logic         data_mode,
    output logic         fec_on
);

  logic tclk;
  logic [17:0] align_ok;
  logic [89:0] align_id;
  logic [17:0] ltest_ok;
  logic ltest_done;
  logic sync_ok;
  logic [17:0] lane_en;
  logic lanes_up;
  logic [1:0] reg_tx_width;
  logic [1:0] tx_run_width;
  logic [1:0] reg_rx_width;
  logic [79:0] reg_rx_map;
  int pll_count;

  cd_clk_gate u_cg (
      .clk_in (lclk),
      .en     (tx_clk_en),
      .test_en(1'b0),
      .clk_out(tclk)
  );

  // PLL lock after a fixed time with every lane requested, lost in SLEEP
  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pll_count <= 0;
      lanes_up  <= 1'b0;
    end else if (lane_en != '1 || sleep) begin
      pll_count <= 0;
      lanes_up  <= 1'b0;
    end else if (pll_count < PLL_CYCLES) begin
      pll_count <= pll_count + 1;
    end else begin
      lanes_up <= 1'b1;
    end
  end

  cd_lan u_lan (
      .lclk              (lclk),
      .tclk              (tclk),
      .lrst_n            (lrst_n),
      .phy_tx_data       (phy_tx_data),
      .phy_rx_data       (phy_rx_data),
      .phy_rx_eidle      (phy_rx_eidle),
      .rtx_lan_valid     (rtx_lan_valid),
      .rtx_lan_data      (rtx_lan_data),
      .rtx_lan_width     (tag_force ? tag_width : tx_width),
      .lan_rtx_ready     (lan_rtx_ready),
      .lan_rtx_valid     (lan_rtx_valid),
      .lan_rtx_data      (lan_rtx_data),
      .pwr_rtx_tx_on     (tx_on),
      .trn_lan_tx_mode   (tx_mode),
      .trn_lan_rx_mode   (rx_mode),
      .trn_lan_tx_map    (tx_map),
      .trn_lan_rx_map    (rx_map),
      .trn_lan_tx_width  (tx_width),
      .trn_lan_tx_run_width(run_force ? run_width : tx_run_width),
      .trn_lan_rx_width  (rx_width),
      .trn_fec_on        (fec_on),
      .cfg_lt_thresh     (lt_thresh),
      .lan_trn_align_ok  (align_ok),
      .lan_trn_align_id  (align_id),
      .lan_trn_ltest_ok  (ltest_ok),
      .lan_trn_ltest_done(ltest_done),
      .lan_trn_deskew_ok (deskew_ok),
      .lan_trn_sync_ok   (sync_ok),
      .lan_rtx_data_mode (data_mode),
      .lan_reg_lane_err  (lane_err)
  );

  cd_trn u_trn (
      .lclk              (lclk),
      .lrst_n            (lrst_n),
      .trn_lan_tx_mode   (tx_mode),
      .trn_lan_rx_mode   (rx_mode),
      .trn_lan_tx_map    (tx_map),
      .trn_lan_rx_map    (rx_map),
      .trn_lan_tx_width  (tx_width),
      .trn_lan_tx_run_width(tx_run_width),
      .trn_lan_rx_width  (rx_width),
      .lan_trn_align_ok  (align_ok),
      .lan_trn_align_id  (align_id),
      .lan_trn_ltest_ok  (ltest_ok),
      .lan_trn_ltest_done(ltest_done),
      .lan_trn_deskew_ok (deskew_ok),
      .lan_trn_sync_ok   (sync_ok),
      .sbd_trn_valid     (sbd_trn_valid),
      .sbd_trn_msg       (sbd_trn_msg),
      .trn_sbd_ready     (trn_sbd_ready),
      .trn_sbd_valid     (trn_sbd_valid),
      .trn_sbd_msg       (trn_sbd_msg),
      .sbd_trn_ready     (sbd_trn_ready),
      .trn_pwr_lane_en   (lane_en),
      .pwr_trn_lanes_up  (lanes_up),
      .reg_trn_fec_en    (fec_en),
      .trn_fec_on        (fec_on),
      .pwr_trn_sleep     (sleep),
      .pwr_trn_wake      (1'b0),
      .pwr_trn_hold      (1'b0),
      .trn_link_up       (trn_link_up),
      .trn_link_init     (trn_link_init),
      .rtx_trn_retrain   (1'b0),
      .upk_trn_fatal_err (1'b0),
      .pwr_trn_width     (2'd0),
      .trn_pwr_narrow    (),
      .trn_pck_wlm_valid (),
      .trn_pck_wlm_data  (),
      .pck_trn_wlm_ready (1'b0),
      .upk_trn_wlm_valid (wlm_valid),
      .upk_trn_wlm_width (wlm_width),
      .upk_trn_wlm_epoch (u_trn.trn_epoch),
      .rtx_trn_wlm_done  (1'b0),
      .cfg_width         (cfg_width),
      .cfg_spare_en      (cfg_spare_en),
      .cfg_auto_train    (cfg_auto_train),
      .cfg_train         (cfg_train),
      .cfg_retrain       (cfg_retrain),
      .cfg_disable       (cfg_disable),
      .trn_reg_lstate    (lstate),
      .trn_reg_tx_width  (reg_tx_width),
      .trn_reg_rx_width  (reg_rx_width),
      .trn_reg_good      (good),
      .trn_reg_rx_map    (reg_rx_map),
      .trn_reg_reversed  (reversed),
      .trn_reg_retrain   (retrain_evt)
  );

endmodule
