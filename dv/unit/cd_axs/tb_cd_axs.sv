// Loopback of cd_axs against cd_axm, and of cd_stm against itself, and a
// random test of the tag lists alone

module tb_cd_axs;

  import tb_axi_pkg::*;

  localparam int NUM_IDS = 12;
  localparam int WATCHDOG = 400000;
  localparam int AW_QUEUE = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_up = 1'b0;
  logic xmon_en = 1'b0;
  logic port_block = 1'b0;
  int seed = 1;
  string test_case;
  int num_txn = 1500;
  int num_loss = 3;
  int errors = 0;
  longint cycle = 0;
  int loss_epoch = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ------------------------------------------------------------------
  // Subordinate port and manager port nets
  logic [7:0] s_awid;
  logic [47:0] s_awaddr;
  logic [7:0] s_awlen;
  logic [2:0] s_awsize;
  logic [1:0] s_awburst;
  logic s_awlock;
  logic [3:0] s_awcache;
  logic [2:0] s_awprot;
  logic [3:0] s_awqos;
  logic [3:0] s_awregion;
  logic [7:0] s_awuser;
  logic s_awvalid;
  logic s_awready;
  logic [511:0] s_wdata;
  logic [63:0] s_wstrb;
  logic s_wlast;
  logic [7:0] s_wuser;
  logic s_wvalid;
  logic s_wready;
  logic [7:0] s_bid;
  logic [1:0] s_bresp;
  logic [7:0] s_buser;
  logic s_bvalid;
  logic s_bready;
  logic [7:0] s_arid;
  logic [47:0] s_araddr;
  logic [7:0] s_arlen;
  logic [2:0] s_arsize;
  logic [1:0] s_arburst;
  logic s_arlock;
  logic [3:0] s_arcache;
  logic [2:0] s_arprot;
  logic [3:0] s_arqos;
  logic [3:0] s_arregion;
  logic [7:0] s_aruser;
  logic s_arvalid;
  logic s_arready;
  logic [7:0] s_rid;
  logic [511:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;
  logic [7:0] s_ruser;
  logic s_rvalid;
  logic s_rready;

  logic [7:0] m_awid;
  logic [47:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awlock;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic [3:0] m_awqos;
  logic [3:0] m_awregion;
  logic [7:0] m_awuser;
  logic m_awvalid;
  logic m_awready;
  logic [511:0] m_wdata;
  logic [63:0] m_wstrb;
  logic m_wlast;
  logic [7:0] m_wuser;
  logic m_wvalid;
  logic m_wready;
  logic [7:0] m_bid;
  logic [1:0] m_bresp;
  logic [7:0] m_buser;
  logic m_bvalid;
  logic m_bready;
  logic [7:0] m_arid;
  logic [47:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arlock;
  logic [3:0] m_arcache;
  logic [2:0] m_arprot;
  logic [3:0] m_arqos;
  logic [3:0] m_arregion;
  logic [7:0] m_aruser;
  logic m_arvalid;
  logic m_arready;
  logic [7:0] m_rid;
  logic [511:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;
  logic [7:0] m_ruser;
  logic m_rvalid;
  logic m_rready;

  // Message nets
  logic axs_rd_valid, axs_rd_last, axs_rd_ready;
  logic [511:0] axs_rd_data;
  logic [  2:0] axs_rd_cnt;
  logic [  6:0] axs_rd_len;
  logic axs_wr_valid, axs_wr_last, axs_wr_ready;
  logic [511:0] axs_wr_data;
  logic [  2:0] axs_wr_cnt;
  logic [  6:0] axs_wr_len;
  logic axm_rsp_valid, axm_rsp_last, axm_rsp_ready;
  logic [511:0] axm_rsp_data;
  logic [  2:0] axm_rsp_cnt;
  logic [  6:0] axm_rsp_len;
  logic axm_b_valid, axm_b_ready;
  logic [127:0] axm_b_data;
  logic upk_rd_valid, upk_rd_first, upk_rd_last, upk_rd_ready;
  logic [511:0] upk_rd_data;
  logic [  2:0] upk_rd_cnt;
  logic upk_wr_valid, upk_wr_first, upk_wr_last, upk_wr_ready;
  logic [511:0] upk_wr_data;
  logic [  2:0] upk_wr_cnt;
  logic upk_rsp_valid, upk_rsp_first, upk_rsp_last, upk_rsp_ready;
  logic [511:0] upk_rsp_data;
  logic [  2:0] upk_rsp_cnt;
  logic [127:0] upk_rsp_hdr;
  logic upk_b_valid, upk_b_ready;
  logic [7:0] upk_b_id;
  logic [1:0] upk_b_resp;
  logic [7:0] upk_b_user;
  logic axs_idle, axm_idle, axs_slverr;

  int link_errors[5];
  int link_msgs  [5];
  int mem_errors, mem_reads, mem_writes;

  // ------------------------------------------------------------------
  // Units under test
  cd_axs u_axs (
      .lclk             (clk),
      .lrst_n           (rst_n),
      .s_axi_awid       (s_awid),
      .s_axi_awaddr     (s_awaddr),
      .s_axi_awlen      (s_awlen),
      .s_axi_awsize     (s_awsize),
      .s_axi_awburst    (s_awburst),
      .s_axi_awlock     (s_awlock),
      .s_axi_awcache    (s_awcache),
      .s_axi_awprot     (s_awprot),
      .s_axi_awqos      (s_awqos),
      .s_axi_awregion   (s_awregion),
      .s_axi_awuser     (s_awuser),
      .s_axi_awvalid    (s_awvalid),
      .s_axi_awready    (s_awready),
      .s_axi_wdata      (s_wdata),
      .s_axi_wstrb      (s_wstrb),
      .s_axi_wlast      (s_wlast),
      .s_axi_wuser      (s_wuser),
      .s_axi_wvalid     (s_wvalid),
      .s_axi_wready     (s_wready),
      .s_axi_bid        (s_bid),
      .s_axi_bresp      (s_bresp),
      .s_axi_buser      (s_buser),
      .s_axi_bvalid     (s_bvalid),
      .s_axi_bready     (s_bready),
      .s_axi_arid       (s_arid),
      .s_axi_araddr     (s_araddr),
      .s_axi_arlen      (s_arlen),
      .s_axi_arsize     (s_arsize),
      .s_axi_arburst    (s_arburst),
      .s_axi_arlock     (s_arlock),
      .s_axi_arcache    (s_arcache),
      .s_axi_arprot     (s_arprot),
      .s_axi_arqos      (s_arqos),
      .s_axi_arregion   (s_arregion),
      .s_axi_aruser     (s_aruser),
      .s_axi_arvalid    (s_arvalid),
      .s_axi_arready    (s_arready),
      .s_axi_rid        (s_rid),
      .s_axi_rdata      (s_rdata),
      .s_axi_rresp      (s_rresp),
      .s_axi_rlast      (s_rlast),
      .s_axi_ruser      (s_ruser),
      .s_axi_rvalid     (s_rvalid),
      .s_axi_rready     (s_rready),
      .axs_pck_rd_valid (axs_rd_valid),
      .axs_pck_rd_data  (axs_rd_data),
      .axs_pck_rd_cnt   (axs_rd_cnt),
      .axs_pck_rd_last  (axs_rd_last),
      .axs_pck_rd_len   (axs_rd_len),
      .pck_axs_rd_ready (axs_rd_ready),
      .axs_pck_wr_valid (axs_wr_valid),
      .axs_pck_wr_data  (axs_wr_data),
      .axs_pck_wr_cnt   (axs_wr_cnt),
      .axs_pck_wr_last  (axs_wr_last),
      .axs_pck_wr_len   (axs_wr_len),
      .pck_axs_wr_ready (axs_wr_ready),
      .axs_pck_wr_next_valid(),
      .axs_pck_wr_next_data(),
      .axs_pck_wr_next_cnt(),
      .axs_pck_wr_next_last(),
      .axs_pck_wr_next_len(),
      .pck_axs_wr_next_ready(1'b0),
      .upk_axs_rsp_valid(upk_rsp_valid),
      .upk_axs_rsp_data (upk_rsp_data),
      .upk_axs_rsp_cnt  (upk_rsp_cnt),
      .upk_axs_rsp_hdr  (upk_rsp_hdr),
      .upk_axs_rsp_first(upk_rsp_first),
      .upk_axs_rsp_last (upk_rsp_last),
      .axs_upk_rsp_ready(upk_rsp_ready),
      .upk_axs_b_valid  (upk_b_valid),
      .upk_axs_b_id     (upk_b_id),
      .upk_axs_b_resp   (upk_b_resp),
      .upk_axs_b_user   (upk_b_user),
      .axs_upk_b_ready  (upk_b_ready),
      .trn_link_up      (link_up),
      .trn_link_lost    (!link_up),
      .pwr_port_block   (port_block),
      .axs_pwr_idle     (axs_idle),
      .axs_reg_slverr   (axs_slverr)
  );

  cd_axm u_axm (
      .lclk             (clk),
      .lrst_n           (rst_n),
      .m_axi_awid       (m_awid),
      .m_axi_awaddr     (m_awaddr),
      .m_axi_awlen      (m_awlen),
      .m_axi_awsize     (m_awsize),
      .m_axi_awburst    (m_awburst),
      .m_axi_awlock     (m_awlock),
      .m_axi_awcache    (m_awcache),
      .m_axi_awprot     (m_awprot),
      .m_axi_awqos      (m_awqos),
      .m_axi_awregion   (m_awregion),
      .m_axi_awuser     (m_awuser),
      .m_axi_awvalid    (m_awvalid),
      .m_axi_awready    (m_awready),
      .m_axi_wdata      (m_wdata),
      .m_axi_wstrb      (m_wstrb),
      .m_axi_wlast      (m_wlast),
      .m_axi_wuser      (m_wuser),
      .m_axi_wvalid     (m_wvalid),
      .m_axi_wready     (m_wready),
      .m_axi_bid        (m_bid),
      .m_axi_bresp      (m_bresp),
      .m_axi_buser      (m_buser),
      .m_axi_bvalid     (m_bvalid),
      .m_axi_bready     (m_bready),
      .m_axi_arid       (m_arid),
      .m_axi_araddr     (m_araddr),
      .m_axi_arlen      (m_arlen),
      .m_axi_arsize     (m_arsize),
      .m_axi_arburst    (m_arburst),
      .m_axi_arlock     (m_arlock),
      .m_axi_arcache    (m_arcache),
      .m_axi_arprot     (m_arprot),
      .m_axi_arqos      (m_arqos),
      .m_axi_arregion   (m_arregion),
      .m_axi_aruser     (m_aruser),
      .m_axi_arvalid    (m_arvalid),
      .m_axi_arready    (m_arready),
      .m_axi_rid        (m_rid),
      .m_axi_rdata      (m_rdata),
      .m_axi_rresp      (m_rresp),
      .m_axi_rlast      (m_rlast),
      .m_axi_ruser      (m_ruser),
      .m_axi_rvalid     (m_rvalid),
      .m_axi_rready     (m_rready),
      .upk_axm_rd_valid (upk_rd_valid),
      .upk_axm_rd_data  (upk_rd_data),
      .upk_axm_rd_cnt   (upk_rd_cnt),
      .upk_axm_rd_first (upk_rd_first),
      .upk_axm_rd_last  (upk_rd_last),
      .axm_upk_rd_ready (upk_rd_ready),
      .upk_axm_wr_valid (upk_wr_valid),
      .upk_axm_wr_data  (upk_wr_data),
      .upk_axm_wr_cnt   (upk_wr_cnt),
      .upk_axm_wr_first (upk_wr_first),
      .upk_axm_wr_last  (upk_wr_last),
      .axm_upk_wr_ready (upk_wr_ready),
      .axm_pck_rsp_valid(axm_rsp_valid),
      .axm_pck_rsp_data (axm_rsp_data),
      .axm_pck_rsp_cnt  (axm_rsp_cnt),
      .axm_pck_rsp_last (axm_rsp_last),
      .axm_pck_rsp_len  (axm_rsp_len),
      .pck_axm_rsp_ready(axm_rsp_ready),
      .axm_pck_rsp_next_valid(),
      .axm_pck_rsp_next_data(),
      .axm_pck_rsp_next_cnt(),
      .axm_pck_rsp_next_last(),
      .axm_pck_rsp_next_len(),
      .pck_axm_rsp_next_ready(1'b0),
      .axm_pck_b_valid  (axm_b_valid),
      .axm_pck_b_data   (axm_b_data),
      .pck_axm_b_ready  (axm_b_ready),
      .trn_link_up      (link_up),
      .trn_link_lost    (!link_up),
      .cfg_xmon_en      (xmon_en),
      .axm_pwr_idle     (axm_idle)
  );

  // ------------------------------------------------------------------
  // Link model
  tb_link_chan #(
      .NAME("RD"),
      .MAX_DELAY(30)
  ) u_ln_rd (
      .stall_pct(25),
      .gap_pct(20),
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up),
      .src_valid(axs_rd_valid),
      .src_data(axs_rd_data),
      .src_cnt(axs_rd_cnt),
      .src_last(axs_rd_last),
      .src_len(axs_rd_len),
      .src_ready(axs_rd_ready),
      .dst_valid(upk_rd_valid),
      .dst_data(upk_rd_data),
      .dst_cnt(upk_rd_cnt),
      .dst_first(upk_rd_first),
      .dst_hdr(),
      .dst_last(upk_rd_last),
      .dst_ready(upk_rd_ready),
      .errors(link_errors[0]),
      .messages(link_msgs[0])
  );

  tb_link_chan #(
      .NAME("WR"),
      .MAX_DELAY(30)
  ) u_ln_wr (
      .stall_pct(25),
      .gap_pct(20),
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up),
      .src_valid(axs_wr_valid),
      .src_data(axs_wr_data),
      .src_cnt(axs_wr_cnt),
      .src_last(axs_wr_last),
      .src_len(axs_wr_len),
      .src_ready(axs_wr_ready),
      .dst_valid(upk_wr_valid),
      .dst_data(upk_wr_data),
      .dst_cnt(upk_wr_cnt),
      .dst_first(upk_wr_first),
      .dst_hdr(),
      .dst_last(upk_wr_last),
      .dst_ready(upk_wr_ready),
      .errors(link_errors[1]),
      .messages(link_msgs[1])
  );

  tb_link_chan #(
      .NAME("RSP"),
      .MAX_DELAY(30),
      .HDR_BESIDE(1'b1)
  ) u_ln_rsp (
      .stall_pct(25),
      .gap_pct(20),
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up),
      .src_valid(axm_rsp_valid),
      .src_data(axm_rsp_data),
      .src_cnt(axm_rsp_cnt),
      .src_last(axm_rsp_last),
      .src_len(axm_rsp_len),
      .src_ready(axm_rsp_ready),
      .dst_valid(upk_rsp_valid),
      .dst_data(upk_rsp_data),
      .dst_cnt(upk_rsp_cnt),
      .dst_first(upk_rsp_first),
      .dst_hdr(upk_rsp_hdr),
      .dst_last(upk_rsp_last),
      .dst_ready(upk_rsp_ready),
      .errors(link_errors[2]),
      .messages(link_msgs[2])
  );

  // B slots are split into single responses, as the receive B queue does
  typedef struct {
    logic [7:0] id;
    logic [1:0] resp;
    logic [7:0] user;
  } bmsg_t;
  bmsg_t b_flight[$];
  int b_slots = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axm_b_ready <= 1'b0;
      b_flight.delete();
    end else begin
      axm_b_ready <= ($urandom_range(99) < 70);
      if (!link_up) begin
        b_flight.delete();
      end else begin
        if (upk_b_valid && upk_b_ready) void'(b_flight.pop_front());
        if (axm_b_valid && axm_b_ready) begin
          if (axm_b_data[7:0] != 8'h05) begin
            $display("ERROR B slot opcode %0h", axm_b_data[7:0]);
            errors++;
          end
          for (int i = 0; i <= int'(axm_b_data[9:8]); i++) begin
            bmsg_t b;
            b.id   = axm_b_data[10+20*i+:8];
            b.resp = axm_b_data[18+20*i+:2];
            b.user = axm_b_data[20+20*i+:8];
            b_flight.push_back(b);
          end
          b_slots++;
        end
      end
    end
  end

  logic b_show;
  always @(posedge clk) b_show <= (upk_b_valid && !upk_b_ready) || ($urandom_range(99) < 60);
  assign upk_b_valid = link_up && b_show && b_flight.size() > 0;
  assign upk_b_id = (b_flight.size() > 0) ? b_flight[0].id : '0;
  assign upk_b_resp = (b_flight.size() > 0) ? b_flight[0].resp : '0;
  assign upk_b_user = (b_flight.size() > 0) ? b_flight[0].user : '0;

  // ------------------------------------------------------------------
  // Memory behind the manager port
  tb_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .xmon_en(xmon_en),
      .awid(m_awid),
      .awaddr(m_awaddr),
      .awlen(m_awlen),
      .awsize(m_awsize),
      .awburst(m_awburst),
      .awlock(m_awlock),
      .awcache(m_awcache),
      .awprot(m_awprot),
      .awqos(m_awqos),
      .awregion(m_awregion),
      .awuser(m_awuser),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .wdata(m_wdata),
      .wstrb(m_wstrb),
      .wlast(m_wlast),
      .wuser(m_wuser),
      .wvalid(m_wvalid),
      .wready(m_wready),
      .bid(m_bid),
      .bresp(m_bresp),
      .buser(m_buser),
      .bvalid(m_bvalid),
      .bready(m_bready),
      .arid(m_arid),
      .araddr(m_araddr),
      .arlen(m_arlen),
      .arsize(m_arsize),
      .arburst(m_arburst),
      .arlock(m_arlock),
      .arcache(m_arcache),
      .arprot(m_arprot),
      .arqos(m_arqos),
      .arregion(m_arregion),
      .aruser(m_aruser),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .rid(m_rid),
      .rdata(m_rdata),
      .rresp(m_rresp),
      .rlast(m_rlast),
      .ruser(m_ruser),
      .rvalid(m_rvalid),
      .rready(m_rready),
      .errors(mem_errors),
      .reads_done(mem_reads),
      .writes_done(mem_writes)
  );

  // ------------------------------------------------------------------
  // Stream and raw flit loopback
  int st_errors;

  tb_stream u_st (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_up   (link_up),
      .loss_epoch(loss_epoch),
      .port_block(port_block),
      .errors    (st_errors)
  );

  // ------------------------------------------------------------------
  // AXI master and reference model
  typedef struct {
    logic        write;
    logic [7:0]  id;
    logic [47:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    int          excl;      // 0 plain, 1 EXOKAY expected, 2 OKAY expected (write not done)
    int          page;
    int          epoch;
    logic        down;
    logic        must_err;
    int          seen;
  } txn_t;

  txn_t         txns                    [int];
  int           next_handle = 0;
  int           rd_out                  [  256] [$];
  int           wr_out                  [  256] [$];
  int           ar_todo                 [    $];
  int           aw_todo                 [    $];
  int           w_todo                  [    $];
  int           w_beat = 0;
  logic         eager = 1'b0;
  logic         hold_r = 1'b0;
  logic         hold_b = 1'b0;
  logic         hold_w = 1'b0;
  int           rd_page_max = PAGES - 1;
  logic [  7:0] page_wr_id              [PAGES];
  int           wr_page_min = 0;
  int           page_rd                 [PAGES];
  int           page_wr                 [PAGES];
  logic [511:0] ref_line                [LINES];
  logic [ 63:0] ref_known               [LINES];
  int           rd_count = 0;
  int           wr_count = 0;
  int           done_rd = 0;
  int           done_wr = 0;
  int           slverr_seen = 0;
  int           exokay_seen = 0;

  function automatic logic [511:0] w_data(int handle, int beat);
    logic [511:0] v;
    for (int w = 0; w < 16; w++)
    v[32*w+:32] = 32'(handle * 32'h0100_0193 + beat * 32'h85EB_CA6B + w);
    return v;
  endfunction

  // Strobes stay inside the beat's byte lanes; every third write is sparse
  function automatic logic [63:0] w_strb(int handle, int beat);
    txn_t        t;
    logic [47:0] a;
    int          lo;
    int          hi;
    logic [63:0] m;
    logic [63:0] pattern;
    t  = txns[handle];
    a  = beat_addr(t.addr, t.len, t.size, t.burst, beat);
    lo = int'(a[5:0]);
    hi = ((lo >> t.size) << t.size) + (1 << t.size) - 1;
    m  = '0;
    for (int i = lo; i <= hi && i < 64; i++) m[i] = 1'b1;
    pattern = {32'(handle * 32'h2545_F491 + beat), 32'(beat * 32'h9E37_79B9 ^ handle)};
    if (handle % 3 == 0) m &= pattern;
    return m;
  endfunction

  function automatic logic [47:0] pick_addr(int page, logic [2:0] size, logic [1:0] burst,
                                            ref logic [7:0] len);
    int bytes;
    int offset;
    int room;
    logic [47:0] a;
    bytes = 1 << size;
    a = {16'($urandom), 15'($urandom), 5'(page), 12'd0};
    if (burst == 2'b10) begin
      int n;
      n = 2 << $urandom_range(3);
      len = 8'(n - 1);
      offset = ($urandom_range(4095) / bytes) * bytes;
      if (offset / (n * bytes) * (n * bytes) + n * bytes > 4096) offset = 0;
    end else if (burst == 2'b00) begin
      len = 8'($urandom_range(15));
      offset = ($urandom_range(4095) / bytes) * bytes;
    end else begin
      offset = ($urandom_range(4095) / bytes) * bytes;
      if ($urandom_range(9) == 0) offset += $urandom_range(bytes - 1);
      if (offset > 4095) offset = 4095;
      room = (4096 - ((offset / bytes) * bytes)) / bytes;
      if (room > 256) room = 256;
      if ($urandom_range(3) == 0) len = 8'($urandom_range(room - 1));
      else len = 8'($urandom_range(room > 16 ? 15 : room - 1));
    end
    return a | 48'(offset);
  endfunction

  task automatic make_txn(logic write, logic lock, int excl, int force_page,
                          logic [47:0] force_addr, logic [7:0] force_id);
    txn_t t;
    int   p;
    int   tries;
    t.write = write;
    t.lock = lock;
    t.excl = excl;
    t.seen = 0;
    t.must_err = 1'b0;
    if (force_page >= 0) begin
      p = force_page;
      t.id = force_id;
      t.addr = force_addr;
      t.len = 8'd0;
      t.size = 3'd6;
      t.burst = 2'b01;
    end else begin
      tries = 0;
      do begin
        p = write ? $urandom_range(PAGES - 1, wr_page_min) : $urandom_range(rd_page_max, 0);
        tries++;
      end while ((write ? page_rd[p] != 0 : page_wr[p] != 0) && tries < 50);
      if (tries >= 50) return;
      t.id = ($urandom_range(9) == 0) ? 8'($urandom) : 8'($urandom_range(NUM_IDS - 1));
      // Writes to one page share an ID, so they complete in the order they
      // reach memory and the reference can apply them at their B
      if (write && page_wr[p] != 0) t.id = page_wr_id[p];
      if (write) page_wr_id[p] = t.id;
      t.size = ($urandom_range(1) == 0) ? 3'd6 : 3'($urandom_range(6));
      case ($urandom_range(
          9
      ))
        0, 1: t.burst = 2'b10;
        2: t.burst = 2'b00;
        default: t.burst = 2'b01;
      endcase
      t.addr = pick_addr(p, t.size, t.burst, t.len);
    end
    t.page = p;
    t.epoch = loss_epoch;
    t.down = ~link_up;
    txns[next_handle] = t;
    if (write) begin
      page_wr[p]++;
      aw_todo.push_back(next_handle);
      w_todo.push_back(next_handle);
      wr_count++;
    end else begin
      page_rd[p]++;
      ar_todo.push_back(next_handle);
      rd_count++;
    end
    next_handle++;
  endtask

  // AR channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_arvalid <= 1'b0;
    end else begin
      if (s_arvalid && s_arready) begin
        int h;
        h = ar_todo.pop_front();
        if (!link_up) txns[h].must_err = 1'b1;
        rd_out[txns[h].id].push_back(h);
        s_arvalid <= 1'b0;
      end
      if ((!s_arvalid || s_arready) && ar_todo.size() > 0 && (eager || $urandom_range(
              99
          ) < 60)) begin
        txn_t t;
        t = txns[ar_todo[0]];
        s_arvalid  <= 1'b1;
        s_arid     <= t.id;
        s_araddr   <= t.addr;
        s_arlen    <= t.len;
        s_arsize   <= t.size;
        s_arburst  <= t.burst;
        s_arlock   <= t.lock;
        s_arcache  <= ax_cache(t.addr);
        s_arprot   <= ax_prot(t.addr);
        s_arqos    <= ax_qos(t.id);
        s_arregion <= ax_region(t.addr);
        s_aruser   <= ax_user(t.id, t.addr);
      end
    end
  end

  // AW channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_awvalid <= 1'b0;
    end else begin
      if (s_awvalid && s_awready) begin
        int h;
        h = aw_todo.pop_front();
        if (!link_up) txns[h].must_err = 1'b1;
        wr_out[txns[h].id].push_back(h);
        s_awvalid <= 1'b0;
      end
      if ((!s_awvalid || s_awready) && aw_todo.size() > 0 && (eager || $urandom_range(
              99
          ) < 50)) begin
        txn_t t;
        t = txns[aw_todo[0]];
        s_awvalid  <= 1'b1;
        s_awid     <= t.id;
        s_awaddr   <= t.addr;
        s_awlen    <= t.len;
        s_awsize   <= t.size;
        s_awburst  <= t.burst;
        s_awlock   <= t.lock;
        s_awcache  <= ax_cache(t.addr);
        s_awprot   <= ax_prot(t.addr);
        s_awqos    <= ax_qos(t.id);
        s_awregion <= ax_region(t.addr);
        s_awuser   <= ax_user(t.id, t.addr);
      end
    end
  end

  // W channel, in AW order, sometimes ahead of its AW
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_wvalid <= 1'b0;
      w_beat = 0;
    end else begin
      if (s_wvalid && s_wready) begin
        s_wvalid <= 1'b0;
        if (s_wlast) begin
          void'(w_todo.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if ((!s_wvalid || s_wready) && !hold_w && w_todo.size() > 0 && $urandom_range(99) < 70) begin
        int h;
        h = w_todo[0];
        s_wvalid <= 1'b1;
        s_wdata  <= w_data(h, w_beat);
        s_wstrb  <= w_strb(h, w_beat);
        s_wuser  <= w_user(txns[h].id, w_beat);
        s_wlast  <= (w_beat == int'(txns[h].len));
      end
    end
  end

  // Response readiness
  always @(posedge clk) begin
    s_rready <= !hold_r && ($urandom_range(99) < 75);
    s_bready <= !hold_b && ($urandom_range(99) < 75);
  end

  // Read responses against the reference memory
  always @(posedge clk) begin
    if (rst_n && s_rvalid && s_rready) begin
      if (rd_out[s_rid].size() == 0) begin
        $display("ERROR R beat for id %0h with no read outstanding", s_rid);
        errors++;
      end else begin
        int          h;
        txn_t        t;
        logic [47:0] a;
        int          ln;
        logic        lost;
        h = rd_out[s_rid][0];
        t = txns[h];
        lost = (t.epoch != loss_epoch) || t.down;
        a = beat_addr(t.addr, t.len, t.size, t.burst, t.seen);
        ln = line_of(a);
        if (s_rresp == 2'b10) begin
          slverr_seen++;
          if (!lost) begin
            $display("ERROR SLVERR on read id %0h with no link loss", s_rid);
            errors++;
          end
        end else begin
          if (t.must_err) begin
            $display("ERROR read id %0h accepted with the link down got resp %0d", s_rid, s_rresp);
            errors++;
          end
          if (s_rresp !== ((t.excl == 1) ? 2'b01 : 2'b00)) begin
            $display("ERROR read id %0h resp %0d, expected %0d", s_rid, s_rresp, t.excl == 1);
            errors++;
          end
          if (s_rresp == 2'b01) exokay_seen++;
          for (int i = 0; i < 64; i++) begin
            if (ref_known[ln][i] && s_rdata[8*i+:8] !== ref_line[ln][8*i+:8]) begin
              $display("ERROR read id %0h beat %0d byte %0d: %0h, expected %0h", s_rid, t.seen, i,
                       s_rdata[8*i+:8], ref_line[ln][8*i+:8]);
              errors++;
              break;
            end
          end
          if (s_ruser !== r_user(t.id, t.seen)) begin
            $display("ERROR read id %0h beat %0d RUSER %0h", s_rid, t.seen, s_ruser);
            errors++;
          end
        end
        if (s_rlast !== (t.seen == int'(t.len))) begin
          $display("ERROR read id %0h RLAST %0b on beat %0d of len %0d", s_rid, s_rlast, t.seen,
                   t.len);
          errors++;
        end
        if (t.seen == int'(t.len)) begin
          void'(rd_out[s_rid].pop_front());
          page_rd[t.page]--;
          rd_count--;
          done_rd++;
          txns.delete(h);
        end else begin
          txns[h].seen = t.seen + 1;
        end
      end
    end
  end

  // Write responses update the reference memory
  always @(posedge clk) begin
    if (rst_n && s_bvalid && s_bready) begin
      if (wr_out[s_bid].size() == 0) begin
        $display("ERROR B for id %0h with no write outstanding", s_bid);
        errors++;
      end else begin
        int   h;
        txn_t t;
        logic lost;
        logic apply;
        h = wr_out[s_bid].pop_front();
        t = txns[h];
        lost = (t.epoch != loss_epoch) || t.down;
        apply = 1'b0;
        if (s_bresp == 2'b10) begin
          slverr_seen++;
          if (!lost) begin
            $display("ERROR SLVERR on write id %0h with no link loss", s_bid);
            errors++;
          end
        end else begin
          if (t.must_err) begin
            $display("ERROR write id %0h accepted with the link down got resp %0d", s_bid, s_bresp);
            errors++;
          end
          if (s_bresp !== ((t.excl == 1) ? 2'b01 : 2'b00)) begin
            $display("ERROR write id %0h resp %0d, expected excl case %0d", s_bid, s_bresp, t.excl);
            errors++;
          end
          if (s_bresp == 2'b01) exokay_seen++;
          if (s_buser !== b_user(t.id) && !(t.excl == 2)) begin
            $display("ERROR write id %0h BUSER %0h", s_bid, s_buser);
            errors++;
          end
          apply = (t.excl != 2);
        end
        for (int k = 0; k <= int'(t.len); k++) begin
          logic [47:0] a;
          logic [63:0] m;
          logic [511:0] d;
          int ln;
          a  = beat_addr(t.addr, t.len, t.size, t.burst, k);
          ln = line_of(a);
          m  = w_strb(h, k);
          d  = w_data(h, k);
          for (int i = 0; i < 64; i++) begin
            if (m[i]) begin
              if (apply) begin
                ref_line[ln][8*i+:8] = d[8*i+:8];
                ref_known[ln][i] = 1'b1;
              end else if (s_bresp == 2'b10) begin
                ref_known[ln][i] = 1'b0;
              end
            end
          end
        end
        page_wr[t.page]--;
        wr_count--;
        done_wr++;
        txns.delete(h);
      end
    end
  end

  // ------------------------------------------------------------------
  // Link-loss and assertion bookkeeping
  always @(negedge link_up) loss_epoch <= loss_epoch + 1;

  // Full read and write tables, seen from the port. A table also counts as
  // full at the outstanding limit, which holds the address channel with up to
  // two tags free while their responses wait in the output queue.
  int rd_full_cycles = 0;
  int wr_full_cycles = 0;
  int wr_full_before;
  always @(posedge clk) begin
    if (rst_n && s_arvalid && (!u_axs.u_rd.rd_alloc_ok || !u_axs.u_rd.rd_room_any))
      rd_full_cycles++;
    if (rst_n && s_awvalid && (!u_axs.u_wr.wr_alloc_ok || !u_axs.u_wr.wr_room_any))
      wr_full_cycles++;
  end

  int slverr_pulses = 0;
  always @(posedge clk) if (axs_slverr) slverr_pulses++;

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d: rd %0d wr %0d outstanding", cycle, rd_count, wr_count);
      $display("TEST FAILED");
      $finish;
    end
  end

  // A reset in mid-traffic: the reference forgets every open transaction, and
  // bytes an open write may have reached become unknown
  task automatic reset_flush();
    foreach (txns[h]) begin
      if (txns[h].write) begin
        for (int k = 0; k <= int'(txns[h].len); k++) begin
          logic [47:0] a;
          logic [63:0] m;
          a = beat_addr(txns[h].addr, txns[h].len, txns[h].size, txns[h].burst, k);
          m = w_strb(h, k);
          for (int i = 0; i < 64; i++) if (m[i]) ref_known[line_of(a)][i] = 1'b0;
        end
      end
    end
    txns.delete();
    for (int i = 0; i < 256; i++) begin
      rd_out[i].delete();
      wr_out[i].delete();
    end
    ar_todo.delete();
    aw_todo.delete();
    w_todo.delete();
    w_beat = 0;
    for (int p = 0; p < PAGES; p++) begin
      page_rd[p] = 0;
      page_wr[p] = 0;
    end
    rd_count = 0;
    wr_count = 0;
    u_st.reset_flush();
  endtask

  // Wait until every write (or every read) has completed while the other
  // response channel is held
  task automatic wait_writes(logic writes, int limit);
    int n;
    n = 0;
    while ((writes ? (wr_count != 0 || aw_todo.size() != 0) :
            (rd_count != 0 || ar_todo.size() != 0)) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) begin
      $display("ERROR %s did not complete while the other response channel was held",
               writes ? "writes" : "reads");
      errors++;
    end
  endtask

  task automatic wait_quiet(int limit);
    int n;
    n = 0;
    while ((rd_count != 0 || wr_count != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) begin
      $display("ERROR traffic did not drain: rd %0d wr %0d", rd_count, wr_count);
      errors++;
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic random_traffic(int count, int loss_count);
    int made;
    int loss_at[$];
    for (int i = 0; i < loss_count; i++) loss_at.push_back($urandom_range(count - 1));
    made = 0;
    while (made < count) begin
      @(posedge clk);
      foreach (loss_at[i]) begin
        if (loss_at[i] == made) begin
          loss_at[i] = -1;
          link_up <= 1'b0;
          repeat ($urandom_range(300, 20)) @(posedge clk);
          link_up <= 1'b1;
        end
      end
      if ($urandom_range(99) < 50) begin
        int made_before;
        made_before = next_handle;
        if ($urandom_range(1) == 0) begin
          if (rd_count < 140 && ar_todo.size() < 8) make_txn(1'b0, 1'b0, 0, -1, '0, '0);
        end else if (wr_count < 72 && w_todo.size() < 8) begin
          make_txn(1'b1, 1'b0, 0, -1, '0, '0);
        end
        if (next_handle != made_before) made++;
      end
    end
  endtask

  // AWs with their data held back fill the AW queue, which takes 16 headers
  // (the write tags would allow 64)
  task automatic aw_queue_fill();
    int offered;
    int taken;
    offered = AW_QUEUE + 4;
    hold_w  = 1'b1;
    eager   = 1'b1;
    for (int i = 0; i < offered; i++) make_txn(1'b1, 1'b0, 0, -1, '0, '0);
    offered = aw_todo.size();
    repeat (200) @(posedge clk);
    taken = offered - aw_todo.size();
    $display("AW queue: %0d of %0d AWs taken with write data held back", taken, offered);
    if (taken != AW_QUEUE) begin
      $display("ERROR AW queue took %0d AWs without data, expected %0d", taken, AW_QUEUE);
      errors++;
    end
    eager  = 1'b0;
    hold_w = 1'b0;
    wait_quiet(100000);
  endtask

  // Every write tag busy with its B held at the port, then a link loss. Each
  // write has an ID of its own, so the drain engine must pick every tag
  // itself, the highest one too.
  task automatic loss_full();
    int slverr_before;
    int waited;
    int offered;
    int taken;
    hold_b = 1'b1;
    wr_full_before = wr_full_cycles;
    for (int i = 0; i < 80; i++) begin
      int p;
      p = PAGES / 2 + i % (PAGES / 2);
      make_txn(1'b1, 1'b0, 0, p, 48'(p * 4096 + (i / (PAGES / 2)) * 64), 8'(8'h80 + i));
    end
    offered = aw_todo.size();
    waited = 0;
    while (wr_full_cycles == wr_full_before && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (wr_full_cycles == wr_full_before) begin
      $display("ERROR the write table never filled");
      errors++;
    end
    repeat (20) @(posedge clk);

    // With BREADY low the port holds exactly 64 writes
    taken = offered - aw_todo.size();
    $display("cycle %0d: %0d AWs taken with BREADY low", cycle, taken);
    if (taken != 64) begin
      $display("ERROR %0d AWs taken with BREADY low, expected 64", taken);
      errors++;
    end

    slverr_before = slverr_seen;
    link_up <= 1'b0;
    repeat (200) @(posedge clk);
    hold_b = 1'b0;
    repeat (100) @(posedge clk);
    link_up <= 1'b1;
    wait_quiet(100000);
    $display("cycle %0d: full write table lost, %0d SLVERR", cycle, slverr_seen - slverr_before);
    if (slverr_seen - slverr_before < 64 - 2) begin
      $display("ERROR %0d SLVERR after losing a full write table", slverr_seen - slverr_before);
      errors++;
    end
  endtask

  // Single-beat reads on the lower pages and writes of distinct IDs on the
  // upper ones, more of each than the port takes, with RREADY and BREADY low
  task automatic fill_limits(string what);
    int rd_offered;
    int wr_offered;
    int rd_before;
    int wr_before;
    int waited;
    hold_r = 1'b1;
    hold_b = 1'b1;
    eager = 1'b1;
    rd_before = rd_full_cycles;
    wr_before = wr_full_cycles;
    for (int i = 0; i < 140; i++) begin
      int p;
      p = i % (PAGES / 2);
      make_txn(1'b0, 1'b0, 0, p, 48'(p * 4096 + (i / (PAGES / 2)) * 64), 8'(i % NUM_IDS));
    end
    for (int i = 0; i < 72; i++) begin
      int p;
      p = PAGES / 2 + i % (PAGES / 2);
      make_txn(1'b1, 1'b0, 0, p, 48'(p * 4096 + (i / (PAGES / 2)) * 64), 8'(8'h80 + i));
    end
    rd_offered = ar_todo.size();
    wr_offered = aw_todo.size();
    waited = 0;
    while ((rd_full_cycles == rd_before || wr_full_cycles == wr_before) && waited < 10000) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    $display("cycle %0d: %s, %0d reads and %0d writes taken with RREADY and BREADY low", cycle,
             what, rd_offered - ar_todo.size(), wr_offered - aw_todo.size());
    if (rd_offered - ar_todo.size() != 128 || wr_offered - aw_todo.size() != 64) begin
      $display("ERROR %s: %0d reads and %0d writes taken, expected 128 and 64", what,
               rd_offered - ar_todo.size(), wr_offered - aw_todo.size());
      errors++;
    end
    eager = 1'b0;
  endtask

  // Both limits filled, the link lost with everything open, and the full
  // limits available again once the link is back and error mode has ended
  task automatic loss_limits();
    int slverr_before;
    fill_limits("before the loss");
    slverr_before = slverr_seen;
    link_up <= 1'b0;
    repeat (200) @(posedge clk);
    hold_r = 1'b0;
    hold_b = 1'b0;
    repeat (300) @(posedge clk);
    link_up <= 1'b1;
    wait_quiet(100000);
    $display("cycle %0d: full limits lost, %0d SLVERR", cycle, slverr_seen - slverr_before);
    if (slverr_seen - slverr_before < 128 + 64 - 4) begin
      $display("ERROR %0d SLVERR after losing both full limits", slverr_seen - slverr_before);
      errors++;
    end
    if (u_axs.axs_err_mode) begin
      $display("ERROR error mode still on after the loss drained");
      errors++;
    end
    fill_limits("after the loss");
    hold_r = 1'b0;
    hold_b = 1'b0;
    wait_quiet(100000);
  endtask

  task automatic one_txn(logic write, logic lock, int excl, int page, logic [47:0] addr,
                         logic [7:0] id);
    make_txn(write, lock, excl, page, addr, id);
    wait_quiet(20000);
  endtask

  // ------------------------------------------------------------------
  // Tag lists alone
  logic idlist_run = 1'b0;
  logic idlist_done;
  int   idlist_errors;

  tb_idlist u_idlist (
      .clk   (clk),
      .run   (idlist_run),
      .cycles(100000),
      .done  (idlist_done),
      .errors(idlist_errors)
  );

  // ------------------------------------------------------------------
  // Exclusive monitor alone
  logic xmon_run = 1'b0;
  logic xmon_done;
  int   xmon_errors;

  tb_xmon u_xmon (
      .clk   (clk),
      .run   (xmon_run),
      .cycles(60000),
      .done  (xmon_done),
      .errors(xmon_errors)
  );

  // ------------------------------------------------------------------
  // Test sequence
  initial begin
    if ($value$plusargs(
            "TEST=%s", test_case
        ) && test_case != "loopback" && test_case != "cd_axs" && test_case != "idlist" &&
        test_case != "xmon" && test_case != "loss_full" && test_case != "loss_limits" &&
        test_case != "stream") begin
      $display("ERROR unknown test case %s", test_case);
      $display("TEST FAILED");
      $finish;
    end
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (test_case == "idlist") begin
      void'($urandom(seed));
      idlist_run = 1'b1;
      wait (idlist_done);
      if (idlist_errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", idlist_errors);
      $finish;
      wait (1'b0);
    end
    if (test_case == "xmon") begin
      void'($urandom(seed));
      xmon_run = 1'b1;
      wait (xmon_done);
      if (xmon_errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", xmon_errors);
      $finish;
      wait (1'b0);
    end
    if (!$value$plusargs("TXN=%d", num_txn)) num_txn = 1500;
    if (!$value$plusargs("LOSS=%d", num_loss)) num_loss = 3;
    void'($urandom(seed));
    $display("tb_cd_axs: seed %0d, %0d transactions, %0d link losses", seed, num_txn, num_loss);
    for (int i = 0; i < LINES; i++) begin
      ref_line[i]  = init_line(i);
      ref_known[i] = '1;
    end
    for (int p = 0; p < PAGES; p++) begin
      page_rd[p] = 0;
      page_wr[p] = 0;
    end

    // Requests in the first cycle after reset are answered with SLVERR
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    make_txn(1'b0, 1'b0, 0, 3, 48'h0000_0000_3040, 8'h21);
    make_txn(1'b1, 1'b0, 0, 4, 48'h0000_0000_4080, 8'h22);
    wait_quiet(5000);
    link_up <= 1'b1;
    repeat (50) @(posedge clk);

    // Streams and raw flits alone, short enough that a stuck path fails on the
    // drain limit rather than on the wall clock
    if (test_case == "stream") begin
      int pkts0, flits0;
      pkts0 = u_st.pkts_out;
      flits0 = u_st.flits_out;
      u_st.run(60, 16, 30, 40);
      u_st.drain(20000);
      repeat (50) @(posedge clk);
      if (u_st.pkts_out - pkts0 != 60 || u_st.flits_out - flits0 != 40) begin
        $display("ERROR stream: %0d packets and %0d flits out, 60 and 40 sent",
                 u_st.pkts_out - pkts0, u_st.flits_out - flits0);
        errors++;
      end
      errors += st_errors + u_st.ln_errors[0] + u_st.ln_errors[1];
      foreach (link_errors[i]) errors += link_errors[i];
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", errors);
      $finish;
      wait (1'b0);
    end

    if (test_case == "loss_full" || test_case == "loss_limits") begin
      random_traffic(100, 0);
      wait_quiet(100000);
      if (test_case == "loss_full") loss_full();
      else loss_limits();
      errors += mem_errors;
      foreach (link_errors[i]) errors += link_errors[i];
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", errors);
      $finish;
      wait (1'b0);
    end

    // Random traffic with streams and raw flits alongside, and port blocking
    u_st.run(300, 40, 30, 150);
    fork
      random_traffic(num_txn, 0);
      begin
        repeat (4) begin
          repeat ($urandom_range(3000, 500)) @(posedge clk);
          port_block <= 1'b1;
          repeat ($urandom_range(80, 10)) @(posedge clk);
          port_block <= 1'b0;
        end
      end
    join
    wait_quiet(100000);
    u_st.drain(100000);
    if (!axs_idle || !axm_idle || !u_st.stm_idle) begin
      $display("ERROR idle flags low after traffic: axs %0b axm %0b stm %0b", axs_idle, axm_idle,
               u_st.stm_idle);
      errors++;
    end
    $display("cycle %0d: phase one done, reads %0d writes %0d, SLVERR %0d, packets %0d, flits %0d",
             cycle, done_rd, done_wr, slverr_seen, u_st.pkts_out, u_st.flits_out);

    aw_queue_fill();

    // The same with link losses
    u_st.run(300, 40, 30, 150);
    random_traffic(num_txn / 2, num_loss);
    wait_quiet(100000);
    u_st.drain(200000);
    $display("cycle %0d: phase two done, reads %0d writes %0d, SLVERR %0d, packets %0d, flits %0d",
             cycle, done_rd, done_wr, slverr_seen, u_st.pkts_out, u_st.flits_out);
    $display("stream: %0d closing beats, %0d cut pulses, %0d beats and %0d flits lost at losses",
             u_st.cuts_seen, u_st.cut_pulses, u_st.skipped, u_st.flits_skipped);
    if (u_st.cuts_seen != u_st.cut_pulses) begin
      $display("ERROR closing beats %0d against cut pulses %0d", u_st.cuts_seen, u_st.cut_pulses);
      errors++;
    end

    // Writes complete while RREADY is held low, and reads while BREADY is
    rd_page_max = PAGES / 2 - 1;
    wr_page_min = PAGES / 2;
    hold_r = 1'b1;
    random_traffic(300, 0);
    wait_writes(1'b1, 50000);
    hold_r = 1'b0;
    wait_quiet(100000);
    hold_b = 1'b1;
    random_traffic(300, 0);
    wr_full_before = wr_full_cycles;
    for (int extra = 0; extra < 40 && wr_full_cycles == wr_full_before; extra++) begin
      random_traffic(10, 0);
    end
    wait_writes(1'b0, 50000);
    hold_b = 1'b0;
    wait_quiet(100000);
    rd_page_max = PAGES - 1;
    wr_page_min = 0;
    $display("cycle %0d: blocked response phases done, reads %0d writes %0d", cycle, done_rd,
             done_wr);
    $display("AR waited on a full read table for %0d cycles, AW on a full write table for %0d",
             rd_full_cycles, wr_full_cycles);
    if (rd_full_cycles == 0 || wr_full_cycles == 0) begin
      $display("ERROR the read or write table never filled");
      errors++;
    end

    // Reset in mid-traffic, then an access in the first cycle after it
    u_st.run(100, 40, 30, 50);
    fork
      random_traffic(num_txn / 4, 0);
      begin
        repeat ($urandom_range(1500, 300)) @(posedge clk);
        rst_n   <= 1'b0;
        link_up <= 1'b0;
        @(posedge clk);
        reset_flush();
        repeat (4) @(posedge clk);
        reset_flush();
        make_txn(1'b0, 1'b0, 0, 9, 48'h0000_0000_9040, 8'h31);
        make_txn(1'b1, 1'b0, 0, 10, 48'h0000_0000_a080, 8'h32);
        eager = 1'b1;
        rst_n <= 1'b1;
        @(posedge clk);
        @(posedge clk);
        if (!(s_arvalid && s_arready && s_awvalid && s_awready)) begin
          $display("ERROR AR or AW not taken in the first cycle a master may drive them");
          errors++;
        end
        eager = 1'b0;
        repeat ($urandom_range(200, 20)) @(posedge clk);
        link_up <= 1'b1;
      end
    join
    wait_quiet(100000);
    u_st.drain(100000);
    $display("cycle %0d: reset phase done, reads %0d writes %0d, packets %0d, flits %0d", cycle,
             done_rd, done_wr, u_st.pkts_out, u_st.flits_out);

    // Exclusive monitor
    xmon_en <= 1'b1;
    repeat (5) @(posedge clk);
    one_txn(1'b0, 1'b1, 1, 7, 48'h0000_0000_7100, 8'h05);
    one_txn(1'b1, 1'b1, 1, 7, 48'h0000_0000_7100, 8'h05);
    one_txn(1'b1, 1'b1, 2, 7, 48'h0000_0000_7100, 8'h05);
    one_txn(1'b0, 1'b1, 1, 7, 48'h0000_0000_7100, 8'h06);
    one_txn(1'b1, 1'b0, 0, 7, 48'h0000_0000_7100, 8'h09);
    one_txn(1'b1, 1'b1, 2, 7, 48'h0000_0000_7100, 8'h06);
    one_txn(1'b0, 1'b1, 1, 7, 48'h0000_0000_7200, 8'h06);
    one_txn(1'b1, 1'b1, 2, 7, 48'h0000_0000_7200, 8'h07);
    one_txn(1'b1, 1'b1, 1, 7, 48'h0000_0000_7200, 8'h06);

    // Nine IDs: the ninth replaces the oldest, and renewing a reservation
    // replaces only the ID's own
    for (int i = 0; i < 9; i++) one_txn(1'b0, 1'b1, 1, 7, 48'h7400 + 48'(64 * i), 8'(8'h20 + i));
    one_txn(1'b1, 1'b1, 2, 7, 48'h0000_0000_7400, 8'h20);
    one_txn(1'b0, 1'b1, 1, 7, 48'h0000_0000_7440, 8'h21);
    one_txn(1'b0, 1'b1, 1, 7, 48'h0000_0000_7600, 8'h28);
    one_txn(1'b1, 1'b1, 1, 7, 48'h0000_0000_7440, 8'h21);
    one_txn(1'b1, 1'b1, 1, 7, 48'h0000_0000_7480, 8'h22);
    one_txn(1'b1, 1'b1, 2, 7, 48'h0000_0000_7600, 8'h22);

    // Link loss clears every reservation
    one_txn(1'b0, 1'b1, 1, 7, 48'h0000_0000_7800, 8'h05);
    link_up <= 1'b0;
    repeat (100) @(posedge clk);
    link_up <= 1'b1;
    repeat (200) @(posedge clk);
    one_txn(1'b1, 1'b1, 2, 7, 48'h0000_0000_7800, 8'h05);
    one_txn(1'b0, 1'b1, 1, 7, 48'h0000_0000_7800, 8'h05);
    one_txn(1'b1, 1'b1, 1, 7, 48'h0000_0000_7800, 8'h05);
    xmon_en <= 1'b0;
    one_txn(1'b0, 1'b1, 0, 7, 48'h0000_0000_7200, 8'h06);
    one_txn(1'b1, 1'b1, 0, 7, 48'h0000_0000_7200, 8'h06);

    // Stream throughput with 4 KiB packets, no stalls in the link model
    begin
      longint start;
      int     beats0;
      u_st.stall_pct = 0;
      u_st.gap_pct = 0;
      u_st.sink_ready_pct = 100;
      u_st.max_active = 1;
      u_st.valid_pct = 100;
      u_st.start_pct = 100;
      u_st.user_step = 1000;
      beats0 = u_st.beats_out;
      start = cycle;
      u_st.run(40, 64, 0, 0);
      u_st.drain(100000);
      $display("stream throughput: %0d beats out in %0d cycles, %0.3f beats per cycle",
               u_st.beats_out - beats0, cycle - start,
               real'(u_st.beats_out - beats0) / real'(cycle - start));
      if (real'(u_st.beats_out - beats0) / real'(cycle - start) < 0.9) begin
        $display("ERROR stream throughput below 0.9 beats per cycle");
        errors++;
      end
    end

    repeat (50) @(posedge clk);
    errors += mem_errors + st_errors + u_st.ln_errors[0] + u_st.ln_errors[1];
    foreach (link_errors[i]) errors += link_errors[i];
    if (slverr_seen == 0 && num_loss > 0) begin
      $display("ERROR no SLVERR was seen although the link was lost");
      errors++;
    end
    if ((slverr_seen != 0) != (slverr_pulses != 0)) begin
      $display("ERROR SLVERR responses %0d but slverr pulses %0d", slverr_seen, slverr_pulses);
      errors++;
    end
    $display("reads %0d writes %0d, SLVERR %0d, EXOKAY %0d, far reads %0d writes %0d", done_rd,
             done_wr, slverr_seen, exokay_seen, mem_reads, mem_writes);
    $display("cycle %0d", cycle);
    $display("messages RD %0d WR %0d RSP %0d, B slots %0d", link_msgs[0], link_msgs[1],
             link_msgs[2], b_slots);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
