// AXI4 manager on the far side. It issues the AR, AW and W that arrive as
// messages with their original fields and returns R and B as messages. After
// a link loss it finishes the open write burst, drops the responses of
// everything it had issued and takes new messages only once that is done.

module cd_axm (
    input wire lclk,
    input wire lrst_n,
    output wire [7:0] m_axi_awid,
    output wire [47:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire [3:0] m_axi_awqos,
    output wire [3:0] m_axi_awregion,
    output wire [7:0] m_axi_awuser,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [511:0] m_axi_wdata,
    output wire [63:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire [7:0] m_axi_wuser,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [7:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire [7:0] m_axi_buser,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [7:0] m_axi_arid,
    output wire [47:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire [3:0] m_axi_arqos,
    output wire [3:0] m_axi_arregion,
    output wire [7:0] m_axi_aruser,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [7:0] m_axi_rid,
    input wire [511:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire [7:0] m_axi_ruser,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire upk_axm_rd_valid,
    input wire [511:0] upk_axm_rd_data,
    input wire [2:0] upk_axm_rd_cnt,
    input wire upk_axm_rd_first,
    input wire upk_axm_rd_last,
    output wire axm_upk_rd_ready,
    input wire upk_axm_wr_valid,
    input wire [511:0] upk_axm_wr_data,
    input wire [2:0] upk_axm_wr_cnt,
    input wire upk_axm_wr_first,
    input wire upk_axm_wr_last,
    output wire axm_upk_wr_ready,
    output wire axm_pck_rsp_valid,
    output wire [511:0] axm_pck_rsp_data,
    output wire [2:0] axm_pck_rsp_cnt,
    output wire axm_pck_rsp_last,
    output wire [6:0] axm_pck_rsp_len,
    input wire pck_axm_rsp_ready,
    output wire         axm_pck_rsp_next_valid,
    output wire [511:0] axm_pck_rsp_next_data,
    output wire [  2:0] axm_pck_rsp_next_cnt,
    output wire         axm_pck_rsp_next_last,
    output wire [  6:0] axm_pck_rsp_next_len,
    input  wire         pck_axm_rsp_next_ready,
    output wire         axm_pck_rsp_busy,
    output wire axm_pck_b_valid,
    output wire [127:0] axm_pck_b_data,
    input wire pck_axm_b_ready,
    input wire trn_link_up,
    input wire trn_link_lost,
    input wire cfg_xmon_en,
    output wire axm_pwr_idle
);

  `include "cd_msg_defs.vh"

  reg                                  axm_flush;
  wire                                 axm_live_n;
  wire                                 rd_rlast_take;
  wire                                 rd_excl_active;
  wire                                 rd_set;
  wire                                 rd_busy;
  wire                                 rstage_rready;
  wire                                 rstage_busy;
  wire                                 wr_b_take;
  wire                                 xm_wr_pass;
  wire                                 wr_touch;
  wire                                 wr_excl_pending;
  wire                                 wr_local_b_valid;
  wire [                          7:0] wr_local_b_id;
  wire                                 wr_local_b_ready;
  wire                                 wr_busy;
  wire                                 b_ready;
  wire                                 b_busy;
  wire [CD_AX_LOCK_BIT-1:CD_AX_ID_LSB] rd_hdr;
  wire [CD_AX_LOCK_BIT-1:CD_AX_ID_LSB] wr_hdr;

  // Flush after link loss, until everything issued has come back. A retrain
  // is not a loss, so it only pauses the messages.
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      axm_flush <= 1'b1;
    end else if (trn_link_lost) begin
      axm_flush <= 1'b1;
    end else if (trn_link_up && !rd_busy && !wr_busy && !rstage_busy && !b_busy) begin
      axm_flush <= 1'b0;
    end
  end

  // The response readies come from the flush state, which is set in reset,
  // so they are gated with the reset itself.
  assign axm_live_n = ~lrst_n;
  assign m_axi_rready = rstage_rready & ~axm_live_n;
  assign m_axi_bready = b_ready & ~axm_live_n;
  assign rd_rlast_take = m_axi_rvalid & m_axi_rready & m_axi_rlast;

  cd_axm_rd u_rd (
      .lclk            (lclk),
      .lrst_n          (lrst_n),
      .axm_flush       (axm_flush),
      .cfg_xmon_en     (cfg_xmon_en),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_arregion  (m_axi_arregion),
      .m_axi_aruser    (m_axi_aruser),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .upk_axm_rd_valid(upk_axm_rd_valid),
      .upk_axm_rd_data (upk_axm_rd_data),
      .upk_axm_rd_cnt  (upk_axm_rd_cnt),
      .upk_axm_rd_first(upk_axm_rd_first),
      .upk_axm_rd_last (upk_axm_rd_last),
      .axm_upk_rd_ready(axm_upk_rd_ready),
      .rd_rlast_take   (rd_rlast_take),
      .rd_excl_active  (rd_excl_active),
      .rd_set          (rd_set),
      .rd_busy         (rd_busy)
  );

  cd_axm_rstage u_rstage (
      .lclk             (lclk),
      .lrst_n           (lrst_n),
      .stg_flush        (axm_flush),
      .stg_excl         (rd_excl_active),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_ruser      (m_axi_ruser),
      .m_axi_rvalid     (m_axi_rvalid),
      .axm_pck_rsp_valid(axm_pck_rsp_valid),
      .axm_pck_rsp_data (axm_pck_rsp_data),
      .axm_pck_rsp_cnt  (axm_pck_rsp_cnt),
      .axm_pck_rsp_last (axm_pck_rsp_last),
      .axm_pck_rsp_len  (axm_pck_rsp_len),
      .pck_axm_rsp_ready(pck_axm_rsp_ready),
      .axm_pck_rsp_next_valid(axm_pck_rsp_next_valid),
      .axm_pck_rsp_next_data(axm_pck_rsp_next_data),
      .axm_pck_rsp_next_cnt(axm_pck_rsp_next_cnt),
      .axm_pck_rsp_next_last(axm_pck_rsp_next_last),
      .axm_pck_rsp_next_len(axm_pck_rsp_next_len),
      .pck_axm_rsp_next_ready(pck_axm_rsp_next_ready),
      .m_axi_rready     (rstage_rready),
      .stg_busy         (rstage_busy)
  );

  cd_axm_wr u_wr (
      .lclk            (lclk),
      .lrst_n          (lrst_n),
      .axm_flush       (axm_flush),
      .cfg_xmon_en     (cfg_xmon_en),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awregion  (m_axi_awregion),
      .m_axi_awuser    (m_axi_awuser),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wuser     (m_axi_wuser),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .upk_axm_wr_valid(upk_axm_wr_valid),
      .upk_axm_wr_data (upk_axm_wr_data),
      .upk_axm_wr_cnt  (upk_axm_wr_cnt),
      .upk_axm_wr_first(upk_axm_wr_first),
      .upk_axm_wr_last (upk_axm_wr_last),
      .axm_upk_wr_ready(axm_upk_wr_ready),
      .wr_b_take       (wr_b_take),
      .xm_wr_pass      (xm_wr_pass),
      .wr_touch        (wr_touch),
      .wr_excl_pending (wr_excl_pending),
      .wr_local_b_valid(wr_local_b_valid),
      .wr_local_b_id   (wr_local_b_id),
      .wr_local_b_ready(wr_local_b_ready),
      .wr_busy         (wr_busy)
  );

  cd_axm_b u_b (
      .lclk           (lclk),
      .lrst_n         (lrst_n),
      .axm_flush      (axm_flush),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_buser    (m_axi_buser),
      .m_axi_bvalid   (m_axi_bvalid),
      .axm_pck_b_valid(axm_pck_b_valid),
      .axm_pck_b_data (axm_pck_b_data),
      .pck_axm_b_ready(pck_axm_b_ready),
      .m_axi_bready   (b_ready),
      .b_excl_pending (wr_excl_pending),
      .b_local_valid  (wr_local_b_valid),
      .b_local_id     (wr_local_b_id),
      .b_local_ready  (wr_local_b_ready),
      .b_take         (wr_b_take),
      .b_busy         (b_busy)
  );

  // Exclusive monitor
  assign rd_hdr = upk_axm_rd_data[CD_AX_LOCK_BIT-1:CD_AX_ID_LSB];
  assign wr_hdr = upk_axm_wr_data[CD_AX_LOCK_BIT-1:CD_AX_ID_LSB];

  cd_axm_xmon u_xmon (
      .lclk        (lclk),
      .lrst_n      (lrst_n),
      .xm_clear    (axm_flush | ~cfg_xmon_en),
      .xm_set      (rd_set),
      .xm_set_id   (rd_hdr[CD_AX_ID_LSB+:8]),
      .xm_set_addr (rd_hdr[CD_AX_ADDR_LSB+:48]),
      .xm_set_len  (rd_hdr[CD_AX_LEN_LSB+:8]),
      .xm_set_size (rd_hdr[CD_AX_SIZE_LSB+:3]),
      .xm_set_burst(rd_hdr[CD_AX_BURST_LSB+:2]),
      .xm_wr_id    (wr_hdr[CD_AX_ID_LSB+:8]),
      .xm_wr_addr  (wr_hdr[CD_AX_ADDR_LSB+:48]),
      .xm_wr_len   (wr_hdr[CD_AX_LEN_LSB+:8]),
      .xm_wr_size  (wr_hdr[CD_AX_SIZE_LSB+:3]),
      .xm_wr_burst (wr_hdr[CD_AX_BURST_LSB+:2]),
      .xm_wr_pass  (xm_wr_pass),
      .xm_touch    (wr_touch)
  );

  assign axm_pck_rsp_busy = rstage_busy;

  assign axm_pwr_idle = ~axm_flush & ~rd_busy & ~wr_busy & ~rstage_busy & ~b_busy;

endmodule
