// AXI4 subordinate: turns AR, AW and W into link messages and returns R and
// B in per-ID order. While the link is down, and until every transaction
// that was outstanding at the loss has completed, it runs in error mode and
// answers every request with SLVERR.

module cd_axs (
    input wire lclk,
    input wire lrst_n,
    input wire [7:0] s_axi_awid,
    input wire [47:0] s_axi_awaddr,
    input wire [7:0] s_axi_awlen,
    input wire [2:0] s_axi_awsize,
    input wire [1:0] s_axi_awburst,
    input wire s_axi_awlock,
    input wire [3:0] s_axi_awcache,
    input wire [2:0] s_axi_awprot,
    input wire [3:0] s_axi_awqos,
    input wire [3:0] s_axi_awregion,
    input wire [7:0] s_axi_awuser,
    input wire s_axi_awvalid,
    output wire s_axi_awready,
    input wire [511:0] s_axi_wdata,
    input wire [63:0] s_axi_wstrb,
    input wire s_axi_wlast,
    input wire [7:0] s_axi_wuser,
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    output wire [7:0] s_axi_bid,
    output wire [1:0] s_axi_bresp,
    output wire [7:0] s_axi_buser,
    output wire s_axi_bvalid,
    input wire s_axi_bready,
    input wire [7:0] s_axi_arid,
    input wire [47:0] s_axi_araddr,
    input wire [7:0] s_axi_arlen,
    input wire [2:0] s_axi_arsize,
    input wire [1:0] s_axi_arburst,
    input wire s_axi_arlock,
    input wire [3:0] s_axi_arcache,
    input wire [2:0] s_axi_arprot,
    input wire [3:0] s_axi_arqos,
    input wire [3:0] s_axi_arregion,
    input wire [7:0] s_axi_aruser,
    input wire s_axi_arvalid,
    output wire s_axi_arready,
    output wire [7:0] s_axi_rid,
    output wire [511:0] s_axi_rdata,
    output wire [1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire [7:0] s_axi_ruser,
    output wire s_axi_rvalid,
    input wire s_axi_rready,
    output wire axs_pck_rd_valid,
    output wire [511:0] axs_pck_rd_data,
    output wire [2:0] axs_pck_rd_cnt,
    output wire axs_pck_rd_last,
    output wire [6:0] axs_pck_rd_len,
    input wire pck_axs_rd_ready,
    output wire axs_pck_wr_valid,
    output wire [511:0] axs_pck_wr_data,
    output wire [2:0] axs_pck_wr_cnt,
    output wire axs_pck_wr_last,
    output wire [6:0] axs_pck_wr_len,
    input wire pck_axs_wr_ready,
    output wire axs_pck_wr_next_valid,
    output wire [511:0] axs_pck_wr_next_data,
    output wire [2:0] axs_pck_wr_next_cnt,
    output wire axs_pck_wr_next_last,
    output wire [6:0] axs_pck_wr_next_len,
    input wire pck_axs_wr_next_ready,
    output wire axs_pck_wr_busy,
    input wire upk_axs_rsp_valid,
    input wire [511:0] upk_axs_rsp_data,
    input wire [2:0] upk_axs_rsp_cnt,
    input wire [127:0] upk_axs_rsp_hdr,
    input wire upk_axs_rsp_first,
    input wire upk_axs_rsp_last,
    output wire axs_upk_rsp_ready,
    input wire upk_axs_b_valid,
    input wire [7:0] upk_axs_b_id,
    input wire [1:0] upk_axs_b_resp,
    input wire [7:0] upk_axs_b_user,
    output wire axs_upk_b_ready,
    input wire trn_link_up,
    input wire trn_link_lost,
    input wire pwr_port_block,
    output wire axs_pwr_idle,
    output wire axs_reg_slverr
);

  reg  axs_err_mode;
  wire axs_recover;
  wire axs_rd_open;
  wire axs_rd_busy;
  wire axs_rd_slverr;
  wire axs_wr_busy;
  wire axs_wr_settled;
  wire axs_wr_slverr;
  wire axs_block;

  // Error mode. A retrain keeps link-layer state and the messages in flight,
  // so only a loss of the link layer starts it.
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      axs_err_mode <= 1'b1;
    end else if (trn_link_lost) begin
      axs_err_mode <= 1'b1;
    end else if (trn_link_up && !axs_rd_busy && !axs_wr_busy && axs_wr_settled) begin
      axs_err_mode <= 1'b0;
    end
  end

  // Ports are closed while the unit is held in reset, because the reset flops
  // alone would show a free tag.
  assign axs_block   = pwr_port_block | ~lrst_n;
  assign axs_recover = axs_err_mode & trn_link_up;
  assign axs_rd_open = ~axs_block & ~axs_recover;

  cd_axs_rd u_rd (
      .lclk             (lclk),
      .lrst_n           (lrst_n),
      .axs_err_mode     (axs_err_mode),
      .axs_rd_open      (axs_rd_open),
      .s_axi_arid       (s_axi_arid),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arlen      (s_axi_arlen),
      .s_axi_arsize     (s_axi_arsize),
      .s_axi_arburst    (s_axi_arburst),
      .s_axi_arlock     (s_axi_arlock),
      .s_axi_arcache    (s_axi_arcache),
      .s_axi_arprot     (s_axi_arprot),
      .s_axi_arqos      (s_axi_arqos),
      .s_axi_arregion   (s_axi_arregion),
      .s_axi_aruser     (s_axi_aruser),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .s_axi_ruser      (s_axi_ruser),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .axs_pck_rd_valid (axs_pck_rd_valid),
      .axs_pck_rd_data  (axs_pck_rd_data),
      .axs_pck_rd_cnt   (axs_pck_rd_cnt),
      .axs_pck_rd_last  (axs_pck_rd_last),
      .axs_pck_rd_len   (axs_pck_rd_len),
      .pck_axs_rd_ready (pck_axs_rd_ready),
      .upk_axs_rsp_valid(upk_axs_rsp_valid),
      .upk_axs_rsp_data (upk_axs_rsp_data),
      .upk_axs_rsp_cnt  (upk_axs_rsp_cnt),
      .upk_axs_rsp_hdr  (upk_axs_rsp_hdr),
      .upk_axs_rsp_first(upk_axs_rsp_first),
      .upk_axs_rsp_last (upk_axs_rsp_last),
      .axs_upk_rsp_ready(axs_upk_rsp_ready),
      .axs_rd_busy      (axs_rd_busy),
      .axs_rd_slverr    (axs_rd_slverr)
  );

  cd_axs_wr u_wr (
      .lclk            (lclk),
      .lrst_n          (lrst_n),
      .axs_err_mode    (axs_err_mode),
      .axs_recover     (axs_recover),
      .pwr_port_block  (axs_block),
      .s_axi_awid      (s_axi_awid),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awlen     (s_axi_awlen),
      .s_axi_awsize    (s_axi_awsize),
      .s_axi_awburst   (s_axi_awburst),
      .s_axi_awlock    (s_axi_awlock),
      .s_axi_awcache   (s_axi_awcache),
      .s_axi_awprot    (s_axi_awprot),
      .s_axi_awqos     (s_axi_awqos),
      .s_axi_awregion  (s_axi_awregion),
      .s_axi_awuser    (s_axi_awuser),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (s_axi_awready),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_wlast     (s_axi_wlast),
      .s_axi_wuser     (s_axi_wuser),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (s_axi_wready),
      .s_axi_bid       (s_axi_bid),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_buser     (s_axi_buser),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .axs_pck_wr_valid(axs_pck_wr_valid),
      .axs_pck_wr_data (axs_pck_wr_data),
      .axs_pck_wr_cnt  (axs_pck_wr_cnt),
      .axs_pck_wr_last (axs_pck_wr_last),
      .axs_pck_wr_len  (axs_pck_wr_len),
      .pck_axs_wr_ready(pck_axs_wr_ready),
      .axs_pck_wr_next_valid(axs_pck_wr_next_valid),
      .axs_pck_wr_next_data(axs_pck_wr_next_data),
      .axs_pck_wr_next_cnt(axs_pck_wr_next_cnt),
      .axs_pck_wr_next_last(axs_pck_wr_next_last),
      .axs_pck_wr_next_len(axs_pck_wr_next_len),
      .pck_axs_wr_next_ready(pck_axs_wr_next_ready),
      .axs_pck_wr_busy(axs_pck_wr_busy),
      .upk_axs_b_valid (upk_axs_b_valid),
      .upk_axs_b_id    (upk_axs_b_id),
      .upk_axs_b_resp  (upk_axs_b_resp),
      .upk_axs_b_user  (upk_axs_b_user),
      .axs_upk_b_ready (axs_upk_b_ready),
      .axs_wr_busy     (axs_wr_busy),
      .axs_wr_settled  (axs_wr_settled),
      .axs_wr_slverr   (axs_wr_slverr)
  );

  assign axs_pwr_idle   = ~axs_rd_busy & ~axs_wr_busy & axs_wr_settled;
  assign axs_reg_slverr = axs_rd_slverr | axs_wr_slverr;

endmodule
