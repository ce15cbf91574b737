// APB4 register block on aclk. Configuration lives here and is copied into
// the link domain through a toggle handshake whenever it is written, and
// link status and error pulses come back the same way. Event counters live in
// the link domain and are read through a request and acknowledge crossing, so
// such a read takes a few wait states. Remote accesses are sent to the partner
// over the sideband, and the partner's accesses use a second internal port.

module cd_reg #(
    parameter integer LANES   = 18,
    parameter integer MAP_W   = 80,
    parameter integer CLASSES = 5,
    parameter integer CRD_W   = 8,
    parameter integer MSG_W   = 54
) (
    input  wire                     aclk,
    input  wire                     arst_n,
    input  wire                     lclk,
    // The link reset clears the TRAIN and DISABLE hold as it clears cd_trn,
    // and cd_reg_link also samples it through a cd_sync to mask the link
    // inputs while it is under way
    // verilator lint_off SYNCASYNCNET
    input  wire                     lrst_n,
    // verilator lint_on SYNCASYNCNET
    input  wire                     lnk_in_reset,
    input  wire [             11:0] paddr,
    input  wire                     psel,
    input  wire                     penable,
    input  wire                     pwrite,
    input  wire [             31:0] pwdata,
    input  wire [              3:0] pstrb,
    input  wire [              2:0] pprot,
    output wire [             31:0] prdata,
    output wire                     pready,
    output wire                     pslverr,
    output wire                     irq,
    input  wire                     sbd_reg_valid,
    input  wire [        MSG_W-1:0] sbd_reg_msg,
    output wire                     reg_sbd_ready,
    output wire                     reg_sbd_valid,
    output wire [        MSG_W-1:0] reg_sbd_msg,
    input  wire                     sbd_reg_ready,
    output wire [              1:0] cfg_width,
    output wire                     cfg_spare_en,
    output wire                     cfg_wpol_en,
    output wire                     cfg_xmon_en,
    output wire                     cfg_auto_train,
    output wire                     cfg_train,
    output wire                     cfg_retrain,
    output wire                     cfg_disable,
    output wire [CLASSES*CRD_W-1:0] cfg_crd_alloc,
    output wire [        CRD_W-1:0] cfg_pool_cap,
    output wire [    CLASSES*4-1:0] cfg_wrr,
    output wire [             15:0] cfg_replay_timeout,
    output wire [              7:0] cfg_ack_coalesce,
    output wire [              7:0] cfg_retrain_thresh,
    output wire [             15:0] cfg_crd_poll,
    output wire [              7:0] cfg_st_flush,
    output wire [             15:0] cfg_idle_timer,
    output wire [             15:0] cfg_wpol_window,
    output wire [             31:0] cfg_wpol_thr,
    output wire [              1:0] cfg_qstate,
    output wire                     cfg_standby_en,
    output wire [             15:0] cfg_qaccept_to,
    output wire [             15:0] cfg_qactive_idle,
    output wire                     reg_trn_fec_en,
    output wire [              3:0] cfg_lt_thresh,
    input  wire [              2:0] trn_reg_lstate,
    input  wire [              1:0] trn_reg_tx_width,
    input  wire [              1:0] trn_reg_rx_width,
    input  wire [        LANES-1:0] trn_reg_good,
    input  wire [        MAP_W-1:0] trn_reg_rx_map,
    input  wire                     trn_reg_reversed,
    input  wire                     trn_reg_retrain,
    input  wire                     trn_fec_on,
    input  wire [      CLASSES-1:0] pck_reg_tx_msg,
    input  wire [      CLASSES-1:0] upk_reg_rx_msg,
    input  wire                     upk_reg_proto_err,
    input  wire [              6:0] rtx_reg_evt,
    input  wire [        LANES-1:0] lan_reg_lane_err,
    input  wire                     axs_reg_slverr,
    input  wire                     stm_reg_cut,
    input  wire                     fec_reg_end,
    input  wire [              3:0] fec_reg_corrected,
    input  wire                     fec_reg_uncorr,
    input  wire [              1:0] pwr_reg_pstate,
    input  wire                     pwr_reg_wake_valid,
    input  wire [             15:0] pwr_reg_wake_lat,
    input  wire                     pwr_reg_clk_en,
    input  wire                     sbd_up,
    input  wire                     sbd_reg_err,
    input  wire                     sbd_reg_lost,
    input  wire                     sbd_reg_flush
);

  `include "cd_reg_defs.vh"
  `include "cd_msg_defs.vh"

  localparam integer OP_W = 6;
  localparam integer PAY_W = MSG_W - OP_W;
  localparam integer STS_W = CD_ERR_W + 2 + MAP_W + LANES + 2 + 2 + 3;
  localparam integer CFG_W = 3 + 6 + 16 + 32 + 20 + 32 + 24 + 16 + 16 + 32 + 5;
  localparam [CFG_W-1:0] CFG_RESET = {
    3'b000,
    CD_LINK_CFG_RST[5:0],
    CD_CRD_ALLOC1_RST[15:0],
    CD_CRD_ALLOC0_RST,
    CD_WRR_RST[19:0],
    CD_RTX_CFG_RST,
    CD_CRD_CFG_RST[23:0],
    CD_PWR_CFG_RST[31:16],
    CD_WPOL_CFG_RST[15:0],
    CD_WPOL_THR_RST,
    CD_LINK_CFG_RST[11:8],
    CD_LINK_CFG_RST[6]
  };
  localparam integer CNT_INDEX_W = 6;
  localparam integer RES_STATES = 4;

  // Writable bits of the read-write registers
  localparam [31:0] LINK_CFG_MASK = 32'h0000_0F7F;
  localparam [31:0] PWR_CFG_MASK = 32'hFFFF_0007;
  localparam [31:0] PWR_TMR_MASK = 32'hFFFF_FFFF;
  localparam [31:0] WPOL_CFG_MASK = 32'h0000_FFFF;
  localparam [31:0] CRD_ALLOC0_MASK = 32'hFFFF_FFFF;
  localparam [31:0] CRD_ALLOC1_MASK = 32'h0000_FFFF;
  localparam [31:0] WRR_MASK = 32'h000F_FFFF;
  localparam [31:0] RTX_CFG_MASK = 32'hFFFF_FFFF;
  localparam [31:0] CRD_CFG_MASK = 32'h00FF_FFFF;
  localparam [31:0] IRQ_EN_MASK = 32'h0000_00FF;
  localparam [31:0] RMT_CTRL_MASK = 32'h0001_0FFF;
  localparam [31:0] WPOL_THR_MASK = 32'h00FF_7F7F;
  localparam integer RMT_WRITE_BIT = 16;
  localparam integer RMT_ERR_BIT = 30;
  localparam integer RMT_GO_BIT = 31;
  localparam integer RESP_ERR_BIT = 32;

  // verilator lint_off UNUSEDSIGNAL
  // PPROT is ignored, and the link domain needs no strobe for new
  // configuration because it simply follows the copied value.
  wire [3:0] reg_unused;
  // verilator lint_on UNUSEDSIGNAL

  // Resets and crossings
  wire reg_lrst_n;
  wire reg_cfg_busy;
  wire [CFG_W-1:0] reg_cfg_bundle;
  wire [CFG_W-1:0] reg_cfg_link;
  wire reg_cfg_link_valid;
  wire reg_link_train_tog;
  wire reg_link_retrain_tog;
  wire reg_link_disable;
  reg reg_cfg_dirty;
  wire reg_sts_send;
  wire [STS_W-1:0] reg_sts_link;
  wire reg_sts_link_busy;
  wire reg_sts_valid;
  wire [STS_W-1:0] reg_sts_data;
  reg [STS_W-CD_ERR_W-1:0] reg_sts_q;
  wire reg_cnt_req_busy;
  reg reg_cnt_req_send;
  reg [CNT_INDEX_W-1:0] reg_cnt_req_index;
  wire reg_cnt_req_link_valid;
  wire [CNT_INDEX_W-1:0] reg_cnt_req_link_index;
  wire reg_cnt_rsp_link_send;
  wire [31:0] reg_cnt_rsp_link_data;
  wire reg_cnt_rsp_link_busy;
  wire reg_cnt_rsp_valid;
  wire [31:0] reg_cnt_rsp_data;

  // Register storage
  reg [31:0] reg_link_cfg;
  reg [31:0] reg_pwr_cfg;
  reg [31:0] reg_pwr_tmr;
  reg [31:0] reg_wpol_cfg;
  reg [31:0] reg_crd_alloc0;
  reg [31:0] reg_crd_alloc1;
  reg [31:0] reg_wrr;
  reg [31:0] reg_rtx_cfg;
  reg [31:0] reg_crd_cfg;
  reg [31:0] reg_irq_en;
  reg [31:0] reg_rmt_ctrl;
  reg [31:0] reg_rmt_wdata;
  reg [31:0] reg_rmt_rdata;
  reg [31:0] reg_wpol_thr;
  reg [CD_ERR_W-1:0] reg_err_sts;
  reg [7:0] reg_err_log;
  reg reg_train_tog;
  reg reg_retrain_tog;
  reg reg_disable;
  reg [31:0] reg_res_cnt[0:RES_STATES-1];
  reg reg_irq_q;
  reg reg_lnk_reset_prev;
  integer res_state;

  // Status seen from the auxiliary domain, zero while the link is in reset
  wire [2:0] reg_sts_lstate;
  wire [1:0] reg_sts_tx_width;
  wire [1:0] reg_sts_rx_width;
  wire [LANES-1:0] reg_sts_good;
  wire [MAP_W-1:0] reg_sts_map;
  wire reg_sts_reversed;
  wire reg_sts_fec;
  wire [CD_ERR_W-1:0] reg_sts_err;
  wire reg_sts_active;

  // Access port shared by APB and remote requests
  wire reg_apb_access;
  wire [11:0] reg_acc_addr;
  reg reg_acc_hit;
  reg reg_acc_cnt;
  reg [CNT_INDEX_W-1:0] reg_acc_cnt_index;
  reg [31:0] reg_acc_rdata;
  wire [9:0] reg_acc_word;
  wire reg_apb_cnt_read;
  wire reg_apb_done;
  wire reg_wr_en;
  wire [31:0] reg_wr_data;
  wire [31:0] reg_wr_mask;
  wire reg_cfg_write;

  // Counter read engine
  localparam OWNER_APB = 1'b0;
  localparam OWNER_RMT = 1'b1;
  reg reg_cnt_busy;
  reg reg_cnt_have;
  reg reg_cnt_owner;
  reg [31:0] reg_cnt_data;
  wire reg_cnt_idle;
  wire reg_cnt_issue_apb;
  wire reg_cnt_issue_rmt;

  // Remote access
  wire [OP_W-1:0] reg_in_op;
  wire [PAY_W-1:0] reg_in_pay;
  wire reg_in_is_req;
  wire reg_in_take;
  reg reg_rmt_in_valid;
  reg reg_rmt_in_write;
  reg [11:0] reg_rmt_in_addr;
  reg [31:0] reg_rmt_in_data;
  reg reg_rmt_in_wait;
  wire reg_rmt_turn;
  wire reg_rmt_exec;
  wire reg_rmt_cnt_done;
  reg reg_rsp_valid;
  wire reg_rsp_live;
  reg [PAY_W-1:0] reg_rsp_pay;
  reg reg_req_pending;
  reg reg_req_sent;
  reg [MSG_W-1:0] reg_req_msg;
  reg reg_out_valid;
  reg [MSG_W-1:0] reg_out_msg;
  wire reg_out_free;
  wire reg_go;
  wire [31:0] reg_rmt_ctrl_next;

  // Error status
  wire [CD_ERR_W-1:0] reg_err_set;
  wire [CD_ERR_W-1:0] reg_err_clear;
  wire [CD_ERR_W-1:0] reg_err_kept;
  reg [7:0] reg_err_first;
  integer err_bit;

  assign reg_unused = {pprot, reg_cfg_link_valid};

  cd_rst_sync u_lrst_sync (
      .clk      (lclk),
      .rst_in_n (arst_n),
      .rst_out_n(reg_lrst_n)
  );

  // Configuration into the link domain
  assign reg_cfg_bundle = {
    reg_disable,
    reg_retrain_tog,
    reg_train_tog,
    reg_link_cfg[5:0],
    reg_crd_alloc1[15:0],
    reg_crd_alloc0,
    reg_wrr[19:0],
    reg_rtx_cfg,
    reg_crd_cfg[23:0],
    reg_pwr_cfg[31:16],
    reg_wpol_cfg[15:0],
    reg_wpol_thr,
    reg_link_cfg[11:8],
    reg_link_cfg[6]
  };

  cd_reg_xfer #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(CFG_RESET)
  ) u_cfg_xfer (
      .src_clk  (aclk),
      .src_rst_n(arst_n),
      .src_send (reg_cfg_dirty),
      .src_data (reg_cfg_bundle),
      .src_busy (reg_cfg_busy),
      .dst_clk  (lclk),
      .dst_rst_n(reg_lrst_n),
      .dst_valid(reg_cfg_link_valid),
      .dst_data (reg_cfg_link)
  );

  assign {reg_link_disable, reg_link_retrain_tog, reg_link_train_tog} = reg_cfg_link[CFG_W-1-:3];
  assign {cfg_auto_train, cfg_xmon_en, cfg_wpol_en, cfg_spare_en, cfg_width} =
      reg_cfg_link[CFG_W-4-:6];
  assign {cfg_pool_cap, cfg_crd_alloc} = reg_cfg_link[CFG_W-10-:48];
  assign cfg_wrr = reg_cfg_link[CFG_W-58-:20];
  assign {cfg_retrain_thresh, cfg_ack_coalesce, cfg_replay_timeout} = reg_cfg_link[CFG_W-78-:32];
  assign {cfg_st_flush, cfg_crd_poll} = reg_cfg_link[CFG_W-110-:24];
  assign cfg_idle_timer = reg_cfg_link[CFG_W-134-:16];
  assign cfg_wpol_window = reg_cfg_link[CFG_W-150-:16];
  assign cfg_wpol_thr = reg_cfg_link[36:5];
  assign {cfg_lt_thresh, reg_trn_fec_en} = reg_cfg_link[4:0];

  assign cfg_qstate = reg_pwr_cfg[1:0];
  assign cfg_standby_en = reg_pwr_cfg[2];
  assign cfg_qaccept_to = reg_pwr_tmr[15:0];
  assign cfg_qactive_idle = reg_pwr_tmr[31:16];

  // Link-domain half
  cd_reg_link #(
      .LANES  (LANES),
      .MAP_W  (MAP_W),
      .CLASSES(CLASSES),
      .STS_W  (STS_W)
  ) u_link (
      .lclk              (lclk),
      .rst_n             (reg_lrst_n),
      .lnk_rst_n         (lrst_n),
      .link_clk_en       (pwr_reg_clk_en),
      .link_train_tog    (reg_link_train_tog),
      .link_retrain_tog  (reg_link_retrain_tog),
      .link_disable      (reg_link_disable),
      .cfg_train         (cfg_train),
      .cfg_retrain       (cfg_retrain),
      .cfg_disable       (cfg_disable),
      .trn_reg_lstate    (trn_reg_lstate),
      .trn_reg_tx_width  (trn_reg_tx_width),
      .trn_reg_rx_width  (trn_reg_rx_width),
      .trn_reg_good      (trn_reg_good),
      .trn_reg_rx_map    (trn_reg_rx_map),
      .trn_reg_reversed  (trn_reg_reversed),
      .trn_reg_retrain   (trn_reg_retrain),
      .trn_fec_on        (trn_fec_on),
      .pck_reg_tx_msg    (pck_reg_tx_msg),
      .upk_reg_rx_msg    (upk_reg_rx_msg),
      .upk_reg_proto_err (upk_reg_proto_err),
      .rtx_reg_evt       (rtx_reg_evt),
      .lan_reg_lane_err  (lan_reg_lane_err),
      .axs_reg_slverr    (axs_reg_slverr),
      .stm_reg_cut       (stm_reg_cut),
      .fec_reg_end       (fec_reg_end),
      .fec_reg_corrected (fec_reg_corrected),
      .fec_reg_uncorr    (fec_reg_uncorr),
      .pwr_reg_wake_valid(pwr_reg_wake_valid),
      .pwr_reg_wake_lat  (pwr_reg_wake_lat),
      .sts_send          (reg_sts_send),
      .sts_data          (reg_sts_link),
      .sts_busy          (reg_sts_link_busy),
      .cnt_req_valid     (reg_cnt_req_link_valid),
      .cnt_req_index     (reg_cnt_req_link_index),
      .cnt_rsp_send      (reg_cnt_rsp_link_send),
      .cnt_rsp_data      (reg_cnt_rsp_link_data),
      .cnt_rsp_busy      (reg_cnt_rsp_link_busy)
  );

  cd_reg_xfer #(
      .WIDTH(STS_W)
  ) u_sts_xfer (
      .src_clk  (lclk),
      .src_rst_n(reg_lrst_n),
      .src_send (reg_sts_send),
      .src_data (reg_sts_link),
      .src_busy (reg_sts_link_busy),
      .dst_clk  (aclk),
      .dst_rst_n(arst_n),
      .dst_valid(reg_sts_valid),
      .dst_data (reg_sts_data)
  );

  cd_reg_xfer #(
      .WIDTH(CNT_INDEX_W)
  ) u_cnt_req_xfer (
      .src_clk  (aclk),
      .src_rst_n(arst_n),
      .src_send (reg_cnt_req_send),
      .src_data (reg_cnt_req_index),
      .src_busy (reg_cnt_req_busy),
      .dst_clk  (lclk),
      .dst_rst_n(reg_lrst_n),
      .dst_valid(reg_cnt_req_link_valid),
      .dst_data (reg_cnt_req_link_index)
  );

  cd_reg_xfer #(
      .WIDTH(32)
  ) u_cnt_rsp_xfer (
      .src_clk  (lclk),
      .src_rst_n(reg_lrst_n),
      .src_send (reg_cnt_rsp_link_send),
      .src_data (reg_cnt_rsp_link_data),
      .src_busy (reg_cnt_rsp_link_busy),
      .dst_clk  (aclk),
      .dst_rst_n(arst_n),
      .dst_valid(reg_cnt_rsp_valid),
      .dst_data (reg_cnt_rsp_data)
  );

  // Status fields
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      reg_sts_q <= {(STS_W - CD_ERR_W) {1'b0}};
    end else if (lnk_in_reset) begin
      reg_sts_q <= {(STS_W - CD_ERR_W) {1'b0}};
    end else if (reg_sts_valid) begin
      reg_sts_q <= reg_sts_data[STS_W-CD_ERR_W-1:0];
    end
  end

  assign {reg_sts_fec, reg_sts_reversed, reg_sts_map, reg_sts_good, reg_sts_rx_width, reg_sts_tx_width,
          reg_sts_lstate} = reg_sts_q;
  assign reg_sts_err = (reg_sts_valid & ~lnk_in_reset) ? reg_sts_data[STS_W-1-:CD_ERR_W] :
      {CD_ERR_W{1'b0}};
  assign reg_sts_active = (reg_sts_lstate == CD_LST_ACTIVE);

  // Address decode
  assign reg_apb_access = psel & penable;
  assign reg_acc_addr = reg_apb_access ? paddr : reg_rmt_in_addr;
  assign reg_acc_word = reg_acc_addr[11:2];

  always @(*) begin
    reg_acc_hit       = 1'b1;
    reg_acc_cnt       = 1'b0;
    reg_acc_cnt_index = {CNT_INDEX_W{1'b0}};
    reg_acc_rdata     = 32'd0;
    case (reg_acc_addr)
      CD_ID: reg_acc_rdata = CD_ID_VALUE;
      CD_LINK_CFG: reg_acc_rdata = reg_link_cfg;
      CD_LINK_CTRL: reg_acc_rdata = 32'd0;
      CD_LINK_STS:
      reg_acc_rdata = {
        19'd0,
        reg_sts_fec,
        sbd_up,
        reg_sts_reversed,
        pwr_reg_pstate,
        reg_sts_rx_width,
        reg_sts_tx_width,
        reg_sts_lstate,
        reg_sts_active
      };
      CD_LANE_STS: reg_acc_rdata = {{(32 - LANES) {1'b0}}, reg_sts_good};
      CD_RX_MAP0: reg_acc_rdata = {2'd0, reg_sts_map[29:0]};
      CD_RX_MAP1: reg_acc_rdata = {2'd0, reg_sts_map[59:30]};
      CD_RX_MAP2: reg_acc_rdata = {12'd0, reg_sts_map[79:60]};
      CD_PWR_CFG: reg_acc_rdata = reg_pwr_cfg;
      CD_PWR_TMR: reg_acc_rdata = reg_pwr_tmr;
      CD_WPOL_CFG: reg_acc_rdata = reg_wpol_cfg;
      CD_CRD_ALLOC0: reg_acc_rdata = reg_crd_alloc0;
      CD_CRD_ALLOC1: reg_acc_rdata = reg_crd_alloc1;
      CD_WRR: reg_acc_rdata = reg_wrr;
      CD_RTX_CFG: reg_acc_rdata = reg_rtx_cfg;
      CD_CRD_CFG: reg_acc_rdata = reg_crd_cfg;
      CD_ERR_STS: reg_acc_rdata = {{(32 - CD_ERR_W) {1'b0}}, reg_err_sts};
      CD_IRQ_EN: reg_acc_rdata = reg_irq_en;
      CD_ERR_LOG: reg_acc_rdata = {24'd0, reg_err_log};
      CD_RMT_CTRL: reg_acc_rdata = reg_rmt_ctrl;
      CD_RMT_WDATA: reg_acc_rdata = reg_rmt_wdata;
      CD_RMT_RDATA: reg_acc_rdata = reg_rmt_rdata;
      CD_WPOL_THR: reg_acc_rdata = reg_wpol_thr;
      default: begin
        reg_acc_hit = 1'b0;
        if (reg_acc_addr[1:0] == 2'b00) begin
          // Counter words: TX_MSG and RX_MSG, flit events, residency, lane
          // errors, wake figures and FEC counts
          if (reg_acc_word >= 10'd64 && reg_acc_word <= 10'd68) begin
            reg_acc_hit       = 1'b1;
            reg_acc_cnt       = 1'b1;
            reg_acc_cnt_index = reg_acc_word[CNT_INDEX_W-1:0];
          end else if (reg_acc_word >= 10'd72 && reg_acc_word <= 10'd76) begin
            reg_acc_hit       = 1'b1;
            reg_acc_cnt       = 1'b1;
            reg_acc_cnt_index = reg_acc_word[CNT_INDEX_W-1:0] - 6'd3;
          end else if (reg_acc_word >= 10'd80 && reg_acc_word <= 10'd87) begin
            reg_acc_hit       = 1'b1;
            reg_acc_cnt       = 1'b1;
            reg_acc_cnt_index = reg_acc_word[CNT_INDEX_W-1:0] - 6'd6;
          end else if (reg_acc_word >= 10'd88 && reg_acc_word <= 10'd91) begin
            reg_acc_hit   = 1'b1;
            reg_acc_rdata = reg_res_cnt[reg_acc_word[1:0]];
          end else if (reg_acc_word >= 10'd96 && reg_acc_word <= 10'd113) begin
            reg_acc_hit       = 1'b1;
            reg_acc_cnt       = 1'b1;
            reg_acc_cnt_index = reg_acc_word[CNT_INDEX_W-1:0] - 6'd14;
          end else if (reg_acc_word >= 10'd128 && reg_acc_word <= 10'd132) begin
            reg_acc_hit       = 1'b1;
            reg_acc_cnt       = 1'b1;
            reg_acc_cnt_index = reg_acc_word[CNT_INDEX_W-1:0] + 6'd36;
          end
        end
      end
    endcase
  end

  // Counter read engine
  assign reg_cnt_idle = ~reg_cnt_busy & ~reg_cnt_have & ~reg_cnt_req_busy & ~reg_cnt_req_send;
  assign reg_apb_cnt_read = reg_apb_access & ~pwrite & reg_acc_cnt;
  assign reg_cnt_issue_apb = reg_apb_cnt_read & reg_cnt_idle;
  assign reg_cnt_issue_rmt = reg_rmt_turn & ~reg_rmt_in_write & reg_acc_cnt & reg_cnt_idle;
  assign reg_rmt_cnt_done = reg_cnt_have & (reg_cnt_owner == OWNER_RMT);

  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      reg_cnt_busy      <= 1'b0;
      reg_cnt_have      <= 1'b0;
      reg_cnt_owner     <= OWNER_APB;
      reg_cnt_data      <= 32'd0;
      reg_cnt_req_send  <= 1'b0;
      reg_cnt_req_index <= {CNT_INDEX_W{1'b0}};
    end else begin
      if (reg_cnt_req_send && !reg_cnt_req_busy) begin
        reg_cnt_req_send <= 1'b0;
      end
      if (reg_cnt_issue_apb | reg_cnt_issue_rmt) begin
        reg_cnt_busy      <= 1'b1;
        reg_cnt_owner     <= reg_cnt_issue_rmt ? OWNER_RMT : OWNER_APB;
        reg_cnt_req_send  <= 1'b1;
        reg_cnt_req_index <= reg_acc_cnt_index;
      end
      if (reg_cnt_rsp_valid) begin
        reg_cnt_busy <= 1'b0;
        reg_cnt_have <= 1'b1;
        reg_cnt_data <= reg_cnt_rsp_data;
      end
      if ((reg_apb_done & reg_apb_cnt_read) | reg_rmt_cnt_done) begin
        reg_cnt_have <= 1'b0;
      end
    end
  end

  // APB response, only while out of reset
  assign reg_apb_done = reg_apb_access & (~reg_apb_cnt_read |
                                          (reg_cnt_have & (reg_cnt_owner == OWNER_APB)));
  assign pready = reg_apb_done & arst_n;
  assign pslverr = pready & ~reg_acc_hit;
  assign prdata = ~pready ? 32'd0 : reg_apb_cnt_read ? reg_cnt_data : reg_acc_rdata;

  // Register writes from either port
  assign reg_rmt_turn = reg_rmt_in_valid & ~reg_rmt_in_wait & ~reg_rsp_valid & ~reg_apb_access;
  assign reg_rmt_exec = reg_rmt_turn & ~(~reg_rmt_in_write & reg_acc_cnt);
  assign reg_wr_en = (reg_apb_done & pwrite) | (reg_rmt_exec & reg_rmt_in_write);
  assign reg_wr_data = reg_apb_access ? pwdata : reg_rmt_in_data;
  assign reg_wr_mask = reg_apb_access ?
      {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}} : 32'hFFFF_FFFF;
  assign reg_cfg_write = reg_wr_en & ((reg_acc_addr == CD_LINK_CFG) |
      (reg_acc_addr == CD_LINK_CTRL) | (reg_acc_addr == CD_PWR_CFG) |
      (reg_acc_addr == CD_WPOL_CFG) | (reg_acc_addr == CD_CRD_ALLOC0) |
      (reg_acc_addr == CD_CRD_ALLOC1) | (reg_acc_addr == CD_WRR) |
      (reg_acc_addr == CD_RTX_CFG) | (reg_acc_addr == CD_CRD_CFG) |
      (reg_acc_addr == CD_WPOL_THR));

  assign reg_rmt_ctrl_next = (reg_rmt_ctrl & ~(RMT_CTRL_MASK & reg_wr_mask)) |
      (reg_wr_data & RMT_CTRL_MASK & reg_wr_mask);
  assign reg_go = reg_wr_en & (reg_acc_addr == CD_RMT_CTRL) & ~reg_rmt_ctrl[RMT_GO_BIT] &
      reg_wr_mask[RMT_GO_BIT] & reg_wr_data[RMT_GO_BIT];

  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      reg_link_cfg    <= CD_LINK_CFG_RST;
      reg_pwr_cfg     <= CD_PWR_CFG_RST;
      reg_pwr_tmr     <= CD_PWR_TMR_RST;
      reg_wpol_cfg    <= CD_WPOL_CFG_RST;
      reg_crd_alloc0  <= CD_CRD_ALLOC0_RST;
      reg_crd_alloc1  <= CD_CRD_ALLOC1_RST;
      reg_wrr         <= CD_WRR_RST;
      reg_rtx_cfg     <= CD_RTX_CFG_RST;
      reg_crd_cfg     <= CD_CRD_CFG_RST;
      reg_irq_en      <= 32'd0;
      reg_rmt_wdata   <= 32'd0;
      reg_wpol_thr    <= CD_WPOL_THR_RST;
      reg_train_tog   <= 1'b0;
      reg_retrain_tog <= 1'b0;
      reg_disable     <= 1'b0;
    end else if (reg_wr_en) begin
      case (reg_acc_addr)
        CD_LINK_CFG:
        reg_link_cfg <= (reg_link_cfg & ~(LINK_CFG_MASK & reg_wr_mask)) |
            (reg_wr_data & LINK_CFG_MASK & reg_wr_mask);
        CD_LINK_CTRL:
        if (reg_wr_mask[0]) begin
          reg_train_tog   <= reg_train_tog ^ reg_wr_data[CD_CTRL_TRAIN_BIT];
          reg_retrain_tog <= reg_retrain_tog ^ reg_wr_data[CD_CTRL_RETRAIN_BIT];
          reg_disable     <= reg_wr_data[CD_CTRL_DISABLE_BIT];
        end
        CD_PWR_CFG:
        reg_pwr_cfg <= (reg_pwr_cfg & ~(PWR_CFG_MASK & reg_wr_mask)) |
            (reg_wr_data & PWR_CFG_MASK & reg_wr_mask);
        CD_PWR_TMR:
        reg_pwr_tmr <= (reg_pwr_tmr & ~(PWR_TMR_MASK & reg_wr_mask)) |
            (reg_wr_data & PWR_TMR_MASK & reg_wr_mask);
        CD_WPOL_CFG:
        reg_wpol_cfg <= (reg_wpol_cfg & ~(WPOL_CFG_MASK & reg_wr_mask)) |
            (reg_wr_data & WPOL_CFG_MASK & reg_wr_mask);
        CD_CRD_ALLOC0:
        reg_crd_alloc0 <= (reg_crd_alloc0 & ~(CRD_ALLOC0_MASK & reg_wr_mask)) |
            (reg_wr_data & CRD_ALLOC0_MASK & reg_wr_mask);
        CD_CRD_ALLOC1:
        reg_crd_alloc1 <= (reg_crd_alloc1 & ~(CRD_ALLOC1_MASK & reg_wr_mask)) |
            (reg_wr_data & CRD_ALLOC1_MASK & reg_wr_mask);
        CD_WRR:
        reg_wrr <= (reg_wrr & ~(WRR_MASK & reg_wr_mask)) | (reg_wr_data & WRR_MASK & reg_wr_mask);
        CD_RTX_CFG:
        reg_rtx_cfg <= (reg_rtx_cfg & ~(RTX_CFG_MASK & reg_wr_mask)) |
            (reg_wr_data & RTX_CFG_MASK & reg_wr_mask);
        CD_CRD_CFG:
        reg_crd_cfg <= (reg_crd_cfg & ~(CRD_CFG_MASK & reg_wr_mask)) |
            (reg_wr_data & CRD_CFG_MASK & reg_wr_mask);
        CD_IRQ_EN:
        reg_irq_en <= (reg_irq_en & ~(IRQ_EN_MASK & reg_wr_mask)) |
            (reg_wr_data & IRQ_EN_MASK & reg_wr_mask);
        CD_RMT_WDATA:
        if (!reg_rmt_ctrl[RMT_GO_BIT]) begin
          reg_rmt_wdata <= (reg_rmt_wdata & ~reg_wr_mask) | (reg_wr_data & reg_wr_mask);
        end
        CD_WPOL_THR:
        reg_wpol_thr <= (reg_wpol_thr & ~(WPOL_THR_MASK & reg_wr_mask)) |
            (reg_wr_data & WPOL_THR_MASK & reg_wr_mask);
        default: begin
        end
      endcase
    end
  end

  // Configuration crossing: one transfer carries every write made before it
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      reg_cfg_dirty <= 1'b0;
    end else begin
      if (reg_cfg_dirty && !reg_cfg_busy) begin
        reg_cfg_dirty <= 1'b0;
      end
      if (reg_cfg_write) begin
        reg_cfg_dirty <= 1'b1;
      end
    end
  end

  // Error status, log and interrupt
  assign reg_err_set[CD_ERR_CRC_BIT] = reg_sts_err[CD_ERR_CRC_BIT];
  assign reg_err_set[CD_ERR_RETRAIN_BIT] = reg_sts_err[CD_ERR_RETRAIN_BIT];
  assign reg_err_set[CD_ERR_LINK_DOWN_BIT] = reg_sts_err[CD_ERR_LINK_DOWN_BIT] |
      (lnk_in_reset & ~reg_lnk_reset_prev & reg_sts_active);
  assign reg_err_set[CD_ERR_PROTO_BIT] = reg_sts_err[CD_ERR_PROTO_BIT];
  assign reg_err_set[CD_ERR_SB_BIT] = sbd_reg_err;
  assign reg_err_set[CD_ERR_CUT_PKT_BIT] = reg_sts_err[CD_ERR_CUT_PKT_BIT];
  assign reg_err_set[CD_ERR_SLVERR_BIT] = reg_sts_err[CD_ERR_SLVERR_BIT];
  assign reg_err_set[CD_ERR_LANE_BIT] = reg_sts_err[CD_ERR_LANE_BIT];

  assign reg_err_clear = (reg_wr_en & (reg_acc_addr == CD_ERR_STS)) ?
      (reg_wr_data[CD_ERR_W-1:0] & reg_wr_mask[CD_ERR_W-1:0]) : {CD_ERR_W{1'b0}};
  assign reg_err_kept = reg_err_sts & ~reg_err_clear;

  always @(*) begin
    reg_err_first = 8'd0;
    for (err_bit = CD_ERR_W - 1; err_bit >= 0; err_bit = err_bit - 1) begin
      if (reg_err_set[err_bit]) begin
        reg_err_first = err_bit[7:0];
      end
    end
  end

  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      reg_err_sts        <= {CD_ERR_W{1'b0}};
      reg_err_log        <= 8'd0;
      reg_irq_q          <= 1'b0;
      reg_lnk_reset_prev <= 1'b1;
    end else begin
      reg_lnk_reset_prev <= lnk_in_reset;
      reg_err_sts        <= reg_err_kept | reg_err_set;
      if ((reg_err_kept == {CD_ERR_W{1'b0}}) && (reg_err_set != {CD_ERR_W{1'b0}})) begin
        reg_err_log <= reg_err_first;
      end
      reg_irq_q <= |(reg_err_sts & reg_irq_en[CD_ERR_W-1:0]);
    end
  end

  assign irq = reg_irq_q;

  // Residency counters
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      for (res_state = 0; res_state < RES_STATES; res_state = res_state + 1) begin
        reg_res_cnt[res_state] <= 32'd0;
      end
    end else begin
      reg_res_cnt[pwr_reg_pstate] <= reg_res_cnt[pwr_reg_pstate] + 32'd1;
    end
  end

  // Remote access: requests from our CD_RMT_CTRL and answers to the partner
  assign reg_in_op = sbd_reg_msg[MSG_W-1-:OP_W];
  assign reg_in_pay = sbd_reg_msg[PAY_W-1:0];
  assign reg_in_is_req = (reg_in_op == CD_SB_REG_RD) | (reg_in_op == CD_SB_REG_WR);
  assign reg_sbd_ready = ~reg_in_is_req | ~reg_rmt_in_valid;
  assign reg_in_take = sbd_reg_valid & reg_sbd_ready;

  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      reg_rmt_in_valid <= 1'b0;
      reg_rmt_in_write <= 1'b0;
      reg_rmt_in_addr  <= 12'd0;
      reg_rmt_in_data  <= 32'd0;
      reg_rmt_in_wait  <= 1'b0;
      reg_rsp_valid    <= 1'b0;
      reg_rsp_pay      <= {PAY_W{1'b0}};
    end else begin
      if (reg_in_take & reg_in_is_req) begin
        reg_rmt_in_valid <= 1'b1;
        reg_rmt_in_write <= (reg_in_op == CD_SB_REG_WR);
        reg_rmt_in_addr  <= reg_in_pay[11:0];
        reg_rmt_in_data  <= reg_in_pay[47:16];
      end
      if (reg_cnt_issue_rmt) begin
        reg_rmt_in_wait <= 1'b1;
      end
      if (reg_rmt_exec) begin
        reg_rmt_in_valid <= 1'b0;
        reg_rsp_valid <= 1'b1;
        reg_rsp_pay <= {
          {(PAY_W - 33) {1'b0}}, ~reg_acc_hit, reg_rmt_in_write ? 32'd0 : reg_acc_rdata
        };
      end else if (reg_rmt_cnt_done && reg_rmt_in_wait) begin
        reg_rmt_in_valid <= 1'b0;
        reg_rmt_in_wait  <= 1'b0;
        reg_rsp_valid    <= 1'b1;
        reg_rsp_pay      <= {{(PAY_W - 32) {1'b0}}, reg_cnt_data};
      end else if (reg_rsp_valid && reg_out_free) begin
        reg_rsp_valid <= 1'b0;
      end

      // The partner's RESET drops its request and our answer. A counter read
      // already issued for it still completes, and its value is discarded.
      if (sbd_reg_flush) begin
        reg_rmt_in_valid <= 1'b0;
        reg_rmt_in_wait  <= 1'b0;
        reg_rsp_valid    <= 1'b0;
      end
    end
  end

  // Our own remote access. Once the request has left for the sideband, a
  // RESET from the partner that cd_sbd passes on means the partner had taken
  // the request and lost it, so the access ends with ERR.
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      reg_rmt_ctrl    <= 32'd0;
      reg_rmt_rdata   <= 32'd0;
      reg_req_pending <= 1'b0;
      reg_req_sent    <= 1'b0;
      reg_req_msg     <= {MSG_W{1'b0}};
    end else begin
      if (reg_wr_en && (reg_acc_addr == CD_RMT_CTRL) && !reg_rmt_ctrl[RMT_GO_BIT]) begin
        reg_rmt_ctrl[RMT_GO_BIT-2:0] <= reg_rmt_ctrl_next[RMT_GO_BIT-2:0];
      end
      if (reg_go) begin
        reg_rmt_ctrl[RMT_GO_BIT] <= 1'b1;
        reg_rmt_ctrl[RMT_ERR_BIT] <= 1'b0;
        reg_req_pending <= 1'b1;
        reg_req_msg <= reg_rmt_ctrl_next[RMT_WRITE_BIT] ?
            {CD_SB_REG_WR, reg_rmt_wdata, 4'd0, reg_rmt_ctrl_next[11:0]} :
            {CD_SB_REG_RD, 36'd0, reg_rmt_ctrl_next[11:0]};
      end else if (reg_req_pending && reg_out_free && !reg_rsp_live) begin
        reg_req_pending <= 1'b0;
      end
      if (reg_go) begin
        reg_req_sent <= 1'b0;
      end else if (reg_sbd_valid && sbd_reg_ready &&
                   (reg_out_msg[MSG_W-1-:OP_W] != CD_SB_REG_RESP)) begin
        reg_req_sent <= 1'b1;
      end

      if (reg_in_take && (reg_in_op == CD_SB_REG_RESP) && reg_rmt_ctrl[RMT_GO_BIT]) begin
        reg_rmt_ctrl[RMT_GO_BIT]  <= 1'b0;
        reg_rmt_ctrl[RMT_ERR_BIT] <= reg_in_pay[RESP_ERR_BIT];
        reg_rmt_rdata             <= reg_in_pay[31:0];
      end else if (sbd_reg_lost && reg_rmt_ctrl[RMT_GO_BIT] && reg_req_sent) begin
        reg_rmt_ctrl[RMT_GO_BIT]  <= 1'b0;
        reg_rmt_ctrl[RMT_ERR_BIT] <= 1'b1;
      end
    end
  end

  // Message to the sideband: answers go ahead of our own requests
  assign reg_out_free = ~reg_out_valid | sbd_reg_ready;
  assign reg_rsp_live = reg_rsp_valid & ~sbd_reg_flush;

  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      reg_out_valid <= 1'b0;
      reg_out_msg   <= {MSG_W{1'b0}};
    end else if (reg_out_free) begin
      if (reg_rsp_live) begin
        reg_out_valid <= 1'b1;
        reg_out_msg   <= {CD_SB_REG_RESP, reg_rsp_pay};
      end else if (reg_req_pending) begin
        reg_out_valid <= 1'b1;
        reg_out_msg   <= reg_req_msg;
      end else begin
        reg_out_valid <= 1'b0;
      end
    end else if (sbd_reg_flush && (reg_out_msg[MSG_W-1-:OP_W] == CD_SB_REG_RESP)) begin
      reg_out_valid <= 1'b0;
    end
  end

  assign reg_sbd_valid = reg_out_valid;
  assign reg_sbd_msg   = reg_out_msg;

endmodule
