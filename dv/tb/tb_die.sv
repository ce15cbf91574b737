// One die: cd_top with its bus-functional models and PHY power model

module tb_die (
    input  logic         lclk,
    input  logic         lrst_n,
    input  logic         aclk,
    input  logic         arst_n,
    output logic [575:0] phy_tx_data,
    input  logic [575:0] phy_rx_data,
    output logic [ 35:0] phy_pwr_req,
    output logic [ 35:0] phy_pwr_ack,
    input  logic [ 17:0] phy_rx_eidle,
    output logic         sb_tx_clk,
    output logic         sb_tx_data,
    input  logic         sb_rx_clk,
    input  logic         sb_rx_data
);

  import tb_pkg::*;

  `include "cd_reg_defs.vh"

  logic cg_test_en;
  logic [7:0] s_axi_awid;
  logic [47:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awlock;
  logic [3:0] s_axi_awcache;
  logic [2:0] s_axi_awprot;
  logic [3:0] s_axi_awqos;
  logic [3:0] s_axi_awregion;
  logic [7:0] s_axi_awuser;
  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [511:0] s_axi_wdata;
  logic [63:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic [7:0] s_axi_wuser;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [7:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic [7:0] s_axi_buser;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [7:0] s_axi_arid;
  logic [47:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arlock;
  logic [3:0] s_axi_arcache;
  logic [2:0] s_axi_arprot;
  logic [3:0] s_axi_arqos;
  logic [3:0] s_axi_arregion;
  logic [7:0] s_axi_aruser;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [7:0] s_axi_rid;
  logic [511:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic [7:0] s_axi_ruser;
  logic s_axi_rvalid;
  logic s_axi_rready;
  logic [7:0] m_axi_awid;
  logic [47:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic [3:0] m_axi_awregion;
  logic [7:0] m_axi_awuser;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [511:0] m_axi_wdata;
  logic [63:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic [7:0] m_axi_wuser;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [7:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic [7:0] m_axi_buser;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [7:0] m_axi_arid;
  logic [47:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic [3:0] m_axi_arregion;
  logic [7:0] m_axi_aruser;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [7:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic [7:0] m_axi_ruser;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [511:0] s_axis_tdata;
  logic [63:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic [7:0] s_axis_tid;
  logic [7:0] s_axis_tdest;
  logic [7:0] s_axis_tuser;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [511:0] m_axis_tdata;
  logic [63:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [7:0] m_axis_tid;
  logic [7:0] m_axis_tdest;
  logic [7:0] m_axis_tuser;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [511:0] s_flit_data;
  logic s_flit_valid;
  logic s_flit_ready;
  logic [511:0] m_flit_data;
  logic m_flit_last;
  logic m_flit_valid;
  logic m_flit_ready;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic qreqn;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic irq;
  logic link_pwr_en;
  logic [17:0] phy_pll_lock;

  assign cg_test_en = 1'b0;

  // SoC clock gate in front of the design's lclk. The enable is latched while lclk is low,
  // so setting lclk_hold stops the clock low without a short pulse. The models keep lclk.
  bit lclk_hold = 0;
  logic lclk_enable = 1'b1;
  logic dut_lclk;

  always_latch if (!lclk) lclk_enable = !lclk_hold;
  assign dut_lclk = lclk & lclk_enable;

  cd_top dut (
      .lclk(dut_lclk),
      .lrst_n(lrst_n),
      .aclk(aclk),
      .arst_n(arst_n),
      .cg_test_en(cg_test_en),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wuser(s_axi_wuser),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_buser(s_axi_buser),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arregion(s_axi_arregion),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_ruser(s_axi_ruser),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awregion(m_axi_awregion),
      .m_axi_awuser(m_axi_awuser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_buser(m_axi_buser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arregion(m_axi_arregion),
      .m_axi_aruser(m_axi_aruser),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(m_axi_ruser),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tid(s_axis_tid),
      .s_axis_tdest(s_axis_tdest),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tid(m_axis_tid),
      .m_axis_tdest(m_axis_tdest),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .s_flit_data(s_flit_data),
      .s_flit_valid(s_flit_valid),
      .s_flit_ready(s_flit_ready),
      .m_flit_data(m_flit_data),
      .m_flit_last(m_flit_last),
      .m_flit_valid(m_flit_valid),
      .m_flit_ready(m_flit_ready),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .qactive(qactive),
      .irq(irq),
      .link_pwr_en(link_pwr_en),
      .phy_tx_data(phy_tx_data),
      .phy_rx_data(phy_rx_data),
      .phy_pwr_req(phy_pwr_req),
      .phy_pwr_ack(phy_pwr_ack),
      .phy_pll_lock(phy_pll_lock),
      .phy_rx_eidle(phy_rx_eidle),
      .sb_tx_clk(sb_tx_clk),
      .sb_tx_data(sb_tx_data),
      .sb_rx_clk(sb_rx_clk),
      .sb_rx_data(sb_rx_data)
  );

  // PHY power and PLL model
  tb_phy_pwr phy (
      .lclk(lclk),
      .pwr_req(phy_pwr_req),
      .pwr_ack(phy_pwr_ack),
      .pll_lock(phy_pll_lock)
  );

  // Bus-functional models
  tb_axi_mgr axi (
      .lclk(lclk),
      .awid(s_axi_awid),
      .awaddr(s_axi_awaddr),
      .awlen(s_axi_awlen),
      .awsize(s_axi_awsize),
      .awburst(s_axi_awburst),
      .awlock(s_axi_awlock),
      .awcache(s_axi_awcache),
      .awprot(s_axi_awprot),
      .awqos(s_axi_awqos),
      .awregion(s_axi_awregion),
      .awuser(s_axi_awuser),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .wdata(s_axi_wdata),
      .wstrb(s_axi_wstrb),
      .wlast(s_axi_wlast),
      .wuser(s_axi_wuser),
      .wvalid(s_axi_wvalid),
      .wready(s_axi_wready),
      .bid(s_axi_bid),
      .bresp(s_axi_bresp),
      .buser(s_axi_buser),
      .bvalid(s_axi_bvalid),
      .bready(s_axi_bready),
      .arid(s_axi_arid),
      .araddr(s_axi_araddr),
      .arlen(s_axi_arlen),
      .arsize(s_axi_arsize),
      .arburst(s_axi_arburst),
      .arlock(s_axi_arlock),
      .arcache(s_axi_arcache),
      .arprot(s_axi_arprot),
      .arqos(s_axi_arqos),
      .arregion(s_axi_arregion),
      .aruser(s_axi_aruser),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .rid(s_axi_rid),
      .rdata(s_axi_rdata),
      .rresp(s_axi_rresp),
      .rlast(s_axi_rlast),
      .ruser(s_axi_ruser),
      .rvalid(s_axi_rvalid),
      .rready(s_axi_rready)
  );

  // The memory ignores requests while the link domain is in reset, which
  // also covers the cycles before the power-on reset reaches the flops.
  // mem_xmon tells it that this die's cd_axm answers exclusives.
  logic mem_xmon = 1'b0;

  tb_axi_mem mem (
      .clk(lclk),
      .rst_n(lrst_n),
      .xmon_en(mem_xmon),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock(m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awqos(m_axi_awqos),
      .awregion(m_axi_awregion),
      .awuser(m_axi_awuser),
      .awvalid(m_axi_awvalid && lrst_n === 1'b1),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wuser(m_axi_wuser),
      .wvalid(m_axi_wvalid && lrst_n === 1'b1),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .buser(m_axi_buser),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock(m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .arqos(m_axi_arqos),
      .arregion(m_axi_arregion),
      .aruser(m_axi_aruser),
      .arvalid(m_axi_arvalid && lrst_n === 1'b1),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .ruser(m_axi_ruser),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .errors(),
      .reads_done(),
      .writes_done()
  );

  tb_axis_src stream_src (
      .lclk(lclk),
      .tdata(s_axis_tdata),
      .tkeep(s_axis_tkeep),
      .tlast(s_axis_tlast),
      .tid(s_axis_tid),
      .tdest(s_axis_tdest),
      .tuser(s_axis_tuser),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready)
  );

  tb_axis_sink stream_sink (
      .lclk(lclk),
      .tdata(m_axis_tdata),
      .tkeep(m_axis_tkeep),
      .tlast(m_axis_tlast),
      .tid(m_axis_tid),
      .tdest(m_axis_tdest),
      .tuser(m_axis_tuser),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready)
  );

  tb_flit_src flit_src (
      .lclk (lclk),
      .data (s_flit_data),
      .valid(s_flit_valid),
      .ready(s_flit_ready)
  );

  tb_flit_sink flit_sink (
      .lclk (lclk),
      .data (m_flit_data),
      .last (m_flit_last),
      .valid(m_flit_valid),
      .ready(m_flit_ready)
  );

  tb_apb apb (
      .aclk(aclk),
      .arst_n(arst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  tb_qch qch (
      .aclk(aclk),
      .arst_n(arst_n),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .qactive(qactive)
  );

  // Channel bundles for the reference models
  axi_req_t s_aw;
  axi_w_t s_w;
  axi_req_t s_ar;
  axi_r_t s_r;
  axi_req_t m_aw;
  axi_w_t m_w;
  axi_req_t m_ar;
  axi_r_t m_r;
  axis_beat_t s_beat;
  axis_beat_t m_beat;

  assign s_aw = {
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_awregion,
    s_axi_awuser
  };
  assign s_w = {s_axi_wdata, s_axi_wstrb, s_axi_wlast, s_axi_wuser};
  assign s_ar = {
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos,
    s_axi_arregion,
    s_axi_aruser
  };
  assign s_r = {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_ruser};
  assign m_aw = {
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_awregion,
    m_axi_awuser
  };
  assign m_w = {m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser};
  assign m_ar = {
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_arregion,
    m_axi_aruser
  };
  assign m_r = {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_ruser};
  assign s_beat = {
    s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tid, s_axis_tdest, s_axis_tuser
  };
  assign m_beat = {
    m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tid, m_axis_tdest, m_axis_tuser
  };

  // Q-Channel request with the state chosen in CD_PWR_CFG.QSTATE first
  task automatic qchan_request(input logic [1:0] state, input int max_cycles, output bit accepted);
    logic [31:0] config_value;
    apb.apb_read(CD_PWR_CFG, config_value);
    config_value[1:0] = state;
    apb.apb_write(CD_PWR_CFG, config_value);
    qch.request(max_cycles, accepted);
  endtask

endmodule
