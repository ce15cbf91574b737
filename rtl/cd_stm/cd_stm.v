// Stream and raw flit adapter. The transmit half cuts s_axis packets into ST
// messages and the receive half rebuilds them on m_axis. Raw flits bypass
// segmentation and travel whole as RAW messages. A link loss puts the unit
// in flush until the link is up and every cut packet and flit is settled.

module cd_stm (
    input wire lclk,
    input wire lrst_n,
    input wire [511:0] s_axis_tdata,
    input wire [63:0] s_axis_tkeep,
    input wire s_axis_tlast,
    input wire [7:0] s_axis_tid,
    input wire [7:0] s_axis_tdest,
    input wire [7:0] s_axis_tuser,
    input wire s_axis_tvalid,
    output wire s_axis_tready,
    output wire [511:0] m_axis_tdata,
    output wire [63:0] m_axis_tkeep,
    output wire m_axis_tlast,
    output wire [7:0] m_axis_tid,
    output wire [7:0] m_axis_tdest,
    output wire [7:0] m_axis_tuser,
    output wire m_axis_tvalid,
    input wire m_axis_tready,
    input wire [511:0] s_flit_data,
    input wire s_flit_valid,
    output wire s_flit_ready,
    output wire [511:0] m_flit_data,
    output wire m_flit_last,
    output wire m_flit_valid,
    input wire m_flit_ready,
    output wire stm_pck_st_valid,
    output wire [511:0] stm_pck_st_data,
    output wire [2:0] stm_pck_st_cnt,
    output wire stm_pck_st_last,
    output wire [6:0] stm_pck_st_len,
    input wire pck_stm_st_ready,
    output wire stm_pck_st_next_valid,
    output wire [511:0] stm_pck_st_next_data,
    output wire [2:0] stm_pck_st_next_cnt,
    output wire stm_pck_st_next_last,
    output wire [6:0] stm_pck_st_next_len,
    input wire pck_stm_st_next_ready,
    output wire stm_pck_raw_valid,
    output wire [511:0] stm_pck_raw_data,
    output wire [2:0] stm_pck_raw_cnt,
    output wire stm_pck_raw_last,
    output wire [6:0] stm_pck_raw_len,
    input wire pck_stm_raw_ready,
    output wire stm_pck_raw_next_valid,
    output wire [511:0] stm_pck_raw_next_data,
    output wire [2:0] stm_pck_raw_next_cnt,
    output wire stm_pck_raw_next_last,
    output wire [6:0] stm_pck_raw_next_len,
    input wire pck_stm_raw_next_ready,
    output wire stm_pck_st_busy,
    output wire stm_pck_raw_busy,
    input wire upk_stm_st_valid,
    input wire [511:0] upk_stm_st_data,
    input wire [2:0] upk_stm_st_cnt,
    input wire upk_stm_st_first,
    input wire upk_stm_st_last,
    output wire stm_upk_st_ready,
    input wire upk_stm_raw_valid,
    input wire [511:0] upk_stm_raw_data,
    input wire [2:0] upk_stm_raw_cnt,
    input wire upk_stm_raw_first,
    input wire upk_stm_raw_last,
    output wire stm_upk_raw_ready,
    input wire trn_link_lost,
    input wire pwr_port_block,
    input wire [7:0] cfg_st_flush,
    output wire stm_pwr_idle,
    output wire stm_reg_cut
);

  reg  stm_flush;
  wire stm_block;
  wire tx_busy;
  wire rx_busy;
  wire rx_clean;
  wire rx_cut;
  wire raw_busy;
  wire raw_clean;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      stm_flush <= 1'b1;
    end else if (trn_link_lost) begin
      stm_flush <= 1'b1;
    end else if (!tx_busy && rx_clean && raw_clean) begin
      stm_flush <= 1'b0;
    end
  end

  // Inputs stay closed while the unit is held in reset
  assign stm_block = pwr_port_block | ~lrst_n;

  cd_stm_tx u_tx (
      .lclk            (lclk),
      .lrst_n          (lrst_n),
      .stm_flush       (stm_flush),
      .stm_block       (stm_block),
      .cfg_st_flush    (cfg_st_flush),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tkeep    (s_axis_tkeep),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tid      (s_axis_tid),
      .s_axis_tdest    (s_axis_tdest),
      .s_axis_tuser    (s_axis_tuser),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .stm_pck_st_valid(stm_pck_st_valid),
      .stm_pck_st_data (stm_pck_st_data),
      .stm_pck_st_cnt  (stm_pck_st_cnt),
      .stm_pck_st_last (stm_pck_st_last),
      .stm_pck_st_len  (stm_pck_st_len),
      .pck_stm_st_ready(pck_stm_st_ready),
      .stm_pck_st_next_valid(stm_pck_st_next_valid),
      .stm_pck_st_next_data(stm_pck_st_next_data),
      .stm_pck_st_next_cnt(stm_pck_st_next_cnt),
      .stm_pck_st_next_last(stm_pck_st_next_last),
      .stm_pck_st_next_len(stm_pck_st_next_len),
      .pck_stm_st_next_ready(pck_stm_st_next_ready),
      .tx_busy         (tx_busy)
  );

  cd_stm_rx u_rx (
      .lclk            (lclk),
      .lrst_n          (lrst_n),
      .stm_flush       (stm_flush),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tkeep    (m_axis_tkeep),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tid      (m_axis_tid),
      .m_axis_tdest    (m_axis_tdest),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .upk_stm_st_valid(upk_stm_st_valid),
      .upk_stm_st_data (upk_stm_st_data),
      .upk_stm_st_cnt  (upk_stm_st_cnt),
      .upk_stm_st_first(upk_stm_st_first),
      .upk_stm_st_last (upk_stm_st_last),
      .stm_upk_st_ready(stm_upk_st_ready),
      .rx_busy         (rx_busy),
      .rx_clean        (rx_clean),
      .rx_cut          (rx_cut)
  );

  cd_stm_raw u_raw (
      .lclk             (lclk),
      .lrst_n           (lrst_n),
      .stm_flush        (stm_flush),
      .stm_block        (stm_block),
      .s_flit_data      (s_flit_data),
      .s_flit_valid     (s_flit_valid),
      .s_flit_ready     (s_flit_ready),
      .m_flit_data      (m_flit_data),
      .m_flit_last      (m_flit_last),
      .m_flit_valid     (m_flit_valid),
      .m_flit_ready     (m_flit_ready),
      .stm_pck_raw_valid(stm_pck_raw_valid),
      .stm_pck_raw_data (stm_pck_raw_data),
      .stm_pck_raw_cnt  (stm_pck_raw_cnt),
      .stm_pck_raw_last (stm_pck_raw_last),
      .stm_pck_raw_len  (stm_pck_raw_len),
      .pck_stm_raw_ready(pck_stm_raw_ready),
      .stm_pck_raw_next_valid(stm_pck_raw_next_valid),
      .stm_pck_raw_next_data(stm_pck_raw_next_data),
      .stm_pck_raw_next_cnt(stm_pck_raw_next_cnt),
      .stm_pck_raw_next_last(stm_pck_raw_next_last),
      .stm_pck_raw_next_len(stm_pck_raw_next_len),
      .pck_stm_raw_next_ready(pck_stm_raw_next_ready),
      .stm_pck_raw_busy(stm_pck_raw_busy),
      .upk_stm_raw_valid(upk_stm_raw_valid),
      .upk_stm_raw_data (upk_stm_raw_data),
      .upk_stm_raw_cnt  (upk_stm_raw_cnt),
      .upk_stm_raw_first(upk_stm_raw_first),
      .upk_stm_raw_last (upk_stm_raw_last),
      .stm_upk_raw_ready(stm_upk_raw_ready),
      .raw_busy         (raw_busy),
      .raw_clean        (raw_clean)
  );

  assign stm_pck_st_busy = tx_busy;

  assign stm_pwr_idle = ~stm_flush & ~tx_busy & ~rx_busy & ~raw_busy;
  assign stm_reg_cut  = rx_cut;

endmodule
