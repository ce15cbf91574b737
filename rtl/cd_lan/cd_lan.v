// Lane layer between cd_rtx and the PHY. The transmit half on the gated
// transmit clock stripes beats over the mapped lanes, scrambles them and
// sends the training words; the receive half on lclk aligns, tests, maps,
// deskews and descrambles the lanes and rebuilds the beats. A wake from
// electrical idle is remembered on lclk, because the transmit clock may stop
// in the same cycle in which pwr_rtx_tx_on falls.

module cd_lan #(
    parameter integer LANES      = 18,
    parameter integer DATA_LANES = 16,
    parameter integer IDX_W      = 5,
    parameter integer WORD_W     = 32,
    parameter integer BEAT_W     = 512
) (
    input  wire                        lclk,
    input  wire                        tclk,
    input  wire                        lrst_n,
    output wire [    LANES*WORD_W-1:0] phy_tx_data,
    input  wire [    LANES*WORD_W-1:0] phy_rx_data,
    input  wire [           LANES-1:0] phy_rx_eidle,
    input  wire                        rtx_lan_valid,
    input  wire [          BEAT_W-1:0] rtx_lan_data,
    input  wire [                 1:0] rtx_lan_width,
    output wire                        lan_rtx_ready,
    output wire                        lan_rtx_valid,
    output wire [          BEAT_W-1:0] lan_rtx_data,
    input  wire                        pwr_rtx_tx_on,
    input  wire [                 2:0] trn_lan_tx_mode,
    input  wire [                 2:0] trn_lan_rx_mode,
    input  wire [DATA_LANES*IDX_W-1:0] trn_lan_tx_map,
    input  wire [DATA_LANES*IDX_W-1:0] trn_lan_rx_map,
    input  wire [                 1:0] trn_lan_tx_width,
    input  wire [                 1:0] trn_lan_tx_run_width,
    input  wire [                 1:0] trn_lan_rx_width,
    input  wire                        trn_fec_on,
    input  wire [                 3:0] cfg_lt_thresh,
    output wire [           LANES-1:0] lan_trn_align_ok,
    output wire [     LANES*IDX_W-1:0] lan_trn_align_id,
    output wire [           LANES-1:0] lan_trn_ltest_ok,
    output wire                        lan_trn_ltest_done,
    output wire                        lan_trn_deskew_ok,
    output wire                        lan_trn_sync_ok,
    output wire                        lan_rtx_data_mode,
    output wire [           LANES-1:0] lan_reg_lane_err
);

  // Wake tracking on lclk
  reg  lan_tx_off_seen;
  wire lan_tx_sync_sent;
  wire lan_tx_wake;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      lan_tx_off_seen <= 1'b1;
    end else if (!pwr_rtx_tx_on) begin
      lan_tx_off_seen <= 1'b1;
    end else if (lan_tx_sync_sent) begin
      lan_tx_off_seen <= 1'b0;
    end
  end

  assign lan_tx_wake = lan_tx_off_seen & ~lan_tx_sync_sent;

  cd_lan_tx #(
      .LANES     (LANES),
      .DATA_LANES(DATA_LANES),
      .IDX_W     (IDX_W),
      .WORD_W    (WORD_W),
      .BEAT_W    (BEAT_W)
  ) u_tx (
      .tclk         (tclk),
      .lrst_n       (lrst_n),
      .tx_on        (pwr_rtx_tx_on),
      .tx_wake      (lan_tx_wake),
      .tx_sync_sent (lan_tx_sync_sent),
      .rtx_lan_valid(rtx_lan_valid),
      .rtx_lan_data (rtx_lan_data),
      .rtx_lan_width(rtx_lan_width),
      .lan_rtx_ready(lan_rtx_ready),
      .tx_mode      (trn_lan_tx_mode),
      .tx_map       (trn_lan_tx_map),
      .tx_width     (trn_lan_tx_width),
      .tx_run_width (trn_lan_tx_run_width),
      .phy_tx_data  (phy_tx_data)
  );

  // Receive half, split at the mapped words so that each part fits a layout
  wire [DATA_LANES*WORD_W-1:0] lan_rx_word;
  wire [       DATA_LANES-1:0] lan_rx_eidle;
  wire [       DATA_LANES-1:0] lan_rx_active;
  wire [            LANES-1:0] lan_rx_phys_err;

  cd_lan_rx_map #(
      .LANES     (LANES),
      .DATA_LANES(DATA_LANES),
      .IDX_W     (IDX_W),
      .WORD_W    (WORD_W)
  ) u_rx_map (
      .lclk        (lclk),
      .lrst_n      (lrst_n),
      .phy_rx_data (phy_rx_data),
      .phy_rx_eidle(phy_rx_eidle),
      .rx_mode     (trn_lan_rx_mode),
      .rx_map      (trn_lan_rx_map),
      .rx_width    (trn_lan_rx_width),
      .fec_on      (trn_fec_on),
      .lt_thresh   (cfg_lt_thresh),
      .align_ok    (lan_trn_align_ok),
      .align_id    (lan_trn_align_id),
      .ltest_ok    (lan_trn_ltest_ok),
      .ltest_done  (lan_trn_ltest_done),
      .rx_phys_err (lan_rx_phys_err),
      .rx_word_r2  (lan_rx_word),
      .rx_eidle_r2 (lan_rx_eidle),
      .rx_active   (lan_rx_active)
  );

  cd_lan_rx #(
      .LANES     (LANES),
      .DATA_LANES(DATA_LANES),
      .IDX_W     (IDX_W),
      .WORD_W    (WORD_W),
      .BEAT_W    (BEAT_W)
  ) u_rx (
      .lclk         (lclk),
      .lrst_n       (lrst_n),
      .rx_word_r2   (lan_rx_word),
      .rx_eidle_r2  (lan_rx_eidle),
      .rx_active    (lan_rx_active),
      .rx_phys_err  (lan_rx_phys_err),
      .lan_rtx_valid(lan_rtx_valid),
      .lan_rtx_data (lan_rtx_data),
      .rx_mode      (trn_lan_rx_mode),
      .rx_map       (trn_lan_rx_map),
      .rx_width     (trn_lan_rx_width),
      .fec_on       (trn_fec_on),
      .deskew_ok    (lan_trn_deskew_ok),
      .sync_ok      (lan_trn_sync_ok),
      .lane_err     (lan_reg_lane_err)
  );

  // The receiver is in data mode exactly while it reports SYNC done
  assign lan_rtx_data_mode = lan_trn_sync_ok;

endmodule
