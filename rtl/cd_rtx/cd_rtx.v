// Go-back-N retry unit between the packer and the lanes. The transmitter
// numbers data flits, keeps them in a 32-flit replay SRAM until a cumulative
// ACK covers them and replays from the oldest open flit on a NAK or timeout.
// The receiver checks both CRC fields, accepts only the next sequence number
// and owes ACKs and NAKs that the transmitter sends in its headers. With FEC
// on it takes its received windows and their verdicts from cd_fec.

module cd_rtx (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         pck_rtx_valid,
    input  wire [511:0] pck_rtx_data,
    input  wire [  1:0] pck_rtx_beat,
    input  wire         pck_rtx_wlm,
    input  wire         pck_rtx_pending,
    output wire         rtx_pck_ready,
    output wire         rtx_upk_valid,
    output wire [511:0] rtx_upk_data,
    output wire [  1:0] rtx_upk_beat,
    input  wire [ 39:0] crd_rtx_credits,
    input  wire [  4:0] crd_rtx_starved,
    input  wire         crd_rtx_reclaim,
    input  wire         crd_rtx_owed,
    output wire         rtx_crd_hdr_sent,
    output wire         rtx_crd_hdr_valid,
    output wire [ 39:0] rtx_crd_credits,
    output wire [  4:0] rtx_crd_starved,
    output wire         rtx_crd_reclaim,
    output wire         rtx_lan_valid,
    output wire [511:0] rtx_lan_data,
    output wire         rtx_fec_sof,
    output wire [  1:0] rtx_lan_width,
    input  wire         lan_rtx_ready,
    input  wire         lan_rtx_valid,
    input  wire [511:0] lan_rtx_data,
    input  wire         lan_rtx_data_mode,
    input  wire         fec_rtx_valid,
    input  wire [511:0] fec_rtx_data,
    input  wire         fec_rtx_flit,
    input  wire [  1:0] fec_rtx_beat,
    input  wire         fec_rtx_end,
    input  wire         fec_rtx_drop,
    input  wire         fec_rtx_uncorr,
    input  wire [  3:0] fec_rtx_corrected,
    input  wire         trn_link_up,
    input  wire         trn_link_init,
    input  wire         trn_fec_on,
    output reg          rtx_trn_retrain,
    input  wire         pwr_rtx_tx_on,
    input  wire [  1:0] trn_rtx_width,
    output wire         rtx_trn_wlm_done,
    output wire         rtx_pwr_tx_busy,
    output wire         rtx_pwr_idle,
    output wire         rtx_pwr_lm_replay,
    input  wire [ 15:0] cfg_replay_timeout,
    input  wire [  7:0] cfg_ack_coalesce,
    input  wire [  7:0] cfg_retrain_thresh,
    output wire [  6:0] rtx_reg_evt,
    output wire         rtx_reg_fec_end,
    output wire         rtx_reg_fec_uncorr,
    output wire [  3:0] rtx_reg_fec_corrected
);

  // Receiver to transmitter
  wire [7:0] rx_cum_ack;
  wire       rx_hdr_valid;
  wire [7:0] rx_hdr_ack;
  wire       rx_hdr_nak;
  wire       rx_dup;
  wire       rx_nak_req;
  wire       rx_burst_end;
  wire       rx_flit_start;
  wire       rx_retrain;
  wire       rx_evt_accept;
  wire       rx_evt_crc_err;

  // Transmitter status
  wire       tx_busy;
  wire       tx_idle;
  wire       tx_retrain;
  wire       tx_evt_sent;
  wire       tx_evt_nak_sent;
  wire       tx_evt_replay;
  wire       tx_evt_timeout;

  reg        rtx_evt_nak_rcvd;

  cd_rtx_tx u_tx (
      .lclk              (lclk),
      .lrst_n            (lrst_n),
      .pck_rtx_valid     (pck_rtx_valid),
      .pck_rtx_data      (pck_rtx_data),
      .pck_rtx_beat      (pck_rtx_beat),
      .pck_rtx_wlm       (pck_rtx_wlm),
      .pck_rtx_pending   (pck_rtx_pending),
      .rtx_pck_ready     (rtx_pck_ready),
      .crd_rtx_credits   (crd_rtx_credits),
      .crd_rtx_starved   (crd_rtx_starved),
      .crd_rtx_reclaim   (crd_rtx_reclaim),
      .crd_rtx_owed      (crd_rtx_owed),
      .rtx_crd_hdr_sent  (rtx_crd_hdr_sent),
      .rtx_lan_valid     (rtx_lan_valid),
      .rtx_lan_data      (rtx_lan_data),
      .rtx_fec_sof       (rtx_fec_sof),
      .rtx_lan_width     (rtx_lan_width),
      .lan_rtx_ready     (lan_rtx_ready),
      .trn_link_up       (trn_link_up),
      .trn_link_init     (trn_link_init),
      .trn_fec_on        (trn_fec_on),
      .pwr_rtx_tx_on     (pwr_rtx_tx_on),
      .trn_rtx_width     (trn_rtx_width),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_ack_coalesce  (cfg_ack_coalesce),
      .cfg_retrain_thresh(cfg_retrain_thresh),
      .rx_cum_ack        (rx_cum_ack),
      .rx_hdr_valid      (rx_hdr_valid),
      .rx_hdr_ack        (rx_hdr_ack),
      .rx_hdr_nak        (rx_hdr_nak),
      .rx_hdr_starved    (rtx_crd_starved),
      .rx_dup            (rx_dup),
      .rx_nak_req        (rx_nak_req),
      .rx_burst_end      (rx_burst_end),
      .rx_flit_start     (rx_flit_start),
      .tx_busy           (tx_busy),
      .tx_idle           (tx_idle),
      .tx_retrain        (tx_retrain),
      .tx_evt_sent       (tx_evt_sent),
      .tx_evt_nak_sent   (tx_evt_nak_sent),
      .tx_evt_replay     (tx_evt_replay),
      .tx_evt_timeout    (tx_evt_timeout),
      .tx_evt_lm_replay  (rtx_pwr_lm_replay),
      .tx_wlm_done       (rtx_trn_wlm_done)
  );

  cd_rtx_rx u_rx (
      .lclk              (lclk),
      .lrst_n            (lrst_n),
      .lan_rtx_valid     (lan_rtx_valid),
      .lan_rtx_data      (lan_rtx_data),
      .lan_rtx_data_mode (lan_rtx_data_mode),
      .trn_fec_on        (trn_fec_on),
      .fec_rtx_valid     (fec_rtx_valid),
      .fec_rtx_data      (fec_rtx_data),
      .fec_rtx_flit      (fec_rtx_flit),
      .fec_rtx_beat      (fec_rtx_beat),
      .fec_rtx_end       (fec_rtx_end),
      .fec_rtx_drop      (fec_rtx_drop),
      .fec_rtx_uncorr    (fec_rtx_uncorr),
      .fec_rtx_corrected (fec_rtx_corrected),
      .trn_link_up       (trn_link_up),
      .trn_link_init     (trn_link_init),
      .cfg_retrain_thresh(cfg_retrain_thresh),
      .rtx_upk_valid     (rtx_upk_valid),
      .rtx_upk_data      (rtx_upk_data),
      .rtx_upk_beat      (rtx_upk_beat),
      .rtx_crd_hdr_valid (rtx_crd_hdr_valid),
      .rtx_crd_credits   (rtx_crd_credits),
      .rtx_crd_starved   (rtx_crd_starved),
      .rtx_crd_reclaim   (rtx_crd_reclaim),
      .rx_cum_ack        (rx_cum_ack),
      .rx_hdr_valid      (rx_hdr_valid),
      .rx_hdr_ack        (rx_hdr_ack),
      .rx_hdr_nak        (rx_hdr_nak),
      .rx_dup            (rx_dup),
      .rx_nak_req        (rx_nak_req),
      .rx_burst_end      (rx_burst_end),
      .rx_flit_start     (rx_flit_start),
      .rx_retrain        (rx_retrain),
      .rx_evt_accept     (rx_evt_accept),
      .rx_evt_crc_err    (rx_evt_crc_err),
      .rx_evt_fec_end    (rtx_reg_fec_end),
      .rx_evt_fec_uncorr (rtx_reg_fec_uncorr),
      .rx_evt_fec_corrected(rtx_reg_fec_corrected)
  );

  // Retrain request and events
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rtx_trn_retrain  <= 1'b0;
      rtx_evt_nak_rcvd <= 1'b0;
    end else begin
      rtx_trn_retrain  <= tx_retrain || rx_retrain;
      rtx_evt_nak_rcvd <= rx_hdr_valid && rx_hdr_nak;
    end
  end

  assign rtx_reg_evt = {
    tx_evt_timeout,
    tx_evt_replay,
    rtx_evt_nak_rcvd,
    tx_evt_nak_sent,
    rx_evt_crc_err,
    rx_evt_accept,
    tx_evt_sent
  };

  assign rtx_pwr_tx_busy = tx_busy;
  assign rtx_pwr_idle = tx_idle;

endmodule
