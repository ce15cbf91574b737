// Reed-Solomon FEC between cd_rtx and cd_lan, encoder and receiver

module cd_fec (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         cfg_fec_en,
    input  wire         trn_link_up,
    input  wire         rtx_fec_valid,
    input  wire         rtx_fec_sof,
    input  wire [511:0] rtx_fec_data,
    output wire         fec_rtx_ready,
    output wire         fec_lan_valid,
    output wire [511:0] fec_lan_data,
    input  wire         lan_fec_ready,
    input  wire         lan_fec_valid,
    input  wire [511:0] lan_fec_data,
    input  wire         lan_fec_data_mode,
    output wire         fec_rtx_valid,
    output wire [511:0] fec_rtx_data,
    output wire         fec_rtx_flit,
    output wire [  1:0] fec_rtx_beat,
    output wire         fec_rtx_resend,
    output wire         fec_rtx_end,
    output wire         fec_rtx_drop,
    output wire         fec_rtx_uncorr,
    output wire [  3:0] fec_rtx_corrected
);

  cd_fec_tx u_tx (
      .lclk         (lclk),
      .lrst_n       (lrst_n),
      .cfg_fec_en   (cfg_fec_en),
      .trn_link_up  (trn_link_up),
      .rtx_fec_valid(rtx_fec_valid),
      .rtx_fec_sof  (rtx_fec_sof),
      .rtx_fec_data (rtx_fec_data),
      .fec_rtx_ready(fec_rtx_ready),
      .fec_lan_valid(fec_lan_valid),
      .fec_lan_data (fec_lan_data),
      .lan_fec_ready(lan_fec_ready)
  );

  cd_fec_rx u_rx (
      .lclk             (lclk),
      .lrst_n           (lrst_n),
      .cfg_fec_en       (cfg_fec_en),
      .lan_fec_valid    (lan_fec_valid),
      .lan_fec_data     (lan_fec_data),
      .lan_fec_data_mode(lan_fec_data_mode),
      .fec_rtx_valid    (fec_rtx_valid),
      .fec_rtx_data     (fec_rtx_data),
      .fec_rtx_flit     (fec_rtx_flit),
      .fec_rtx_beat     (fec_rtx_beat),
      .fec_rtx_resend   (fec_rtx_resend),
      .fec_rtx_end      (fec_rtx_end),
      .fec_rtx_drop     (fec_rtx_drop),
      .fec_rtx_uncorr   (fec_rtx_uncorr),
      .fec_rtx_corrected(fec_rtx_corrected)
  );

endmodule
