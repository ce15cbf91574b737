// Cordierite-D2D adapter: one die's end of the link

module cd_top (
    input wire lclk,
    input wire lrst_n,
    input wire aclk,
    input wire arst_n,
    input wire cg_test_en,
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
    input wire [11:0] paddr,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr,
    input wire qreqn,
    output wire qacceptn,
    output wire qdeny,
    output wire qactive,
    output wire irq,
    output wire link_pwr_en,
    output wire [575:0] phy_tx_data,
    input wire [575:0] phy_rx_data,
    output wire [35:0] phy_pwr_req,
    input wire [35:0] phy_pwr_ack,
    input wire [17:0] phy_pll_lock,
    input wire [17:0] phy_rx_eidle,
    output wire sb_tx_clk,
    output wire sb_tx_data,
    input wire sb_rx_clk,
    input wire sb_rx_data
);

`include "cd_flit_defs.vh"
`include "cd_msg_defs.vh"

  // Clocks and resets
  wire lclk_core;
  wire lclk_tx;
  wire arst_sync_n;
  wire lrst_sync_n;
  wire lrst_raw_n;
  wire lnk_in_reset_a;
  wire lrst_arst_n;
  wire lrst_seen;
  wire pwr_core_clk_en;
  wire pwr_tx_clk_en;
  wire pwr_lnk_hold;

  // Message sources into the packer
  wire axs_pck_rd_valid;
  wire [CD_BEAT_W-1:0] axs_pck_rd_data;
  wire [CD_SLOT_CNT_W-1:0] axs_pck_rd_cnt;
  wire axs_pck_rd_last;
  wire [CD_MSG_LEN_W-1:0] axs_pck_rd_len;
  wire pck_axs_rd_ready;
  wire axs_pck_wr_valid;
  wire [CD_BEAT_W-1:0] axs_pck_wr_data;
  wire [CD_SLOT_CNT_W-1:0] axs_pck_wr_cnt;
  wire axs_pck_wr_last;
  wire [CD_MSG_LEN_W-1:0] axs_pck_wr_len;
  wire pck_axs_wr_ready;
  wire axs_pck_wr_next_valid;
  wire [CD_BEAT_W-1:0] axs_pck_wr_next_data;
  wire [CD_SLOT_CNT_W-1:0] axs_pck_wr_next_cnt;
  wire axs_pck_wr_next_last;
  wire [CD_MSG_LEN_W-1:0] axs_pck_wr_next_len;
  wire pck_axs_wr_next_ready;
  wire axm_pck_rsp_valid;
  wire [CD_BEAT_W-1:0] axm_pck_rsp_data;
  wire [CD_SLOT_CNT_W-1:0] axm_pck_rsp_cnt;
  wire axm_pck_rsp_last;
  wire [CD_MSG_LEN_W-1:0] axm_pck_rsp_len;
  wire pck_axm_rsp_ready;
  wire axm_pck_rsp_next_valid;
  wire [CD_BEAT_W-1:0] axm_pck_rsp_next_data;
  wire [CD_SLOT_CNT_W-1:0] axm_pck_rsp_next_cnt;
  wire axm_pck_rsp_next_last;
  wire [CD_MSG_LEN_W-1:0] axm_pck_rsp_next_len;
  wire pck_axm_rsp_next_ready;
  wire axm_pck_b_valid;
  wire [CD_SLOT_W-1:0] axm_pck_b_data;
  wire pck_axm_b_ready;
  wire stm_pck_st_valid;
  wire [CD_BEAT_W-1:0] stm_pck_st_data;
  wire [CD_SLOT_CNT_W-1:0] stm_pck_st_cnt;
  wire stm_pck_st_last;
  wire [CD_MSG_LEN_W-1:0] stm_pck_st_len;
  wire pck_stm_st_ready;
  wire stm_pck_st_next_valid;
  wire [CD_BEAT_W-1:0] stm_pck_st_next_data;
  wire [CD_SLOT_CNT_W-1:0] stm_pck_st_next_cnt;
  wire stm_pck_st_next_last;
  wire [CD_MSG_LEN_W-1:0] stm_pck_st_next_len;
  wire pck_stm_st_next_ready;
  wire stm_pck_raw_valid;
  wire [CD_BEAT_W-1:0] stm_pck_raw_data;
  wire [CD_SLOT_CNT_W-1:0] stm_pck_raw_cnt;
  wire stm_pck_raw_last;
  wire [CD_MSG_LEN_W-1:0] stm_pck_raw_len;
  wire pck_stm_raw_ready;
  wire stm_pck_raw_next_valid;
  wire [511:0] stm_pck_raw_next_data;
  wire [2:0] stm_pck_raw_next_cnt;
  wire stm_pck_raw_next_last;
  wire [6:0] stm_pck_raw_next_len;
  wire pck_stm_raw_next_ready;
  wire axs_pck_wr_busy;
  wire axm_pck_rsp_busy;
  wire stm_pck_st_busy;
  wire stm_pck_raw_busy;

  // Message delivery from the unpacker
  wire upk_axm_rd_valid;
  wire [CD_BEAT_W-1:0] upk_axm_rd_data;
  wire [CD_SLOT_CNT_W-1:0] upk_axm_rd_cnt;
  wire upk_axm_rd_first;
  wire upk_axm_rd_last;
  wire axm_upk_rd_ready;
  wire upk_axm_wr_valid;
  wire [CD_BEAT_W-1:0] upk_axm_wr_data;
  wire [CD_SLOT_CNT_W-1:0] upk_axm_wr_cnt;
  wire upk_axm_wr_first;
  wire upk_axm_wr_last;
  wire axm_upk_wr_ready;
  wire upk_axs_rsp_valid;
  wire [CD_BEAT_W-1:0] upk_axs_rsp_data;
  wire [CD_SLOT_CNT_W-1:0] upk_axs_rsp_cnt;
  wire [CD_SLOT_W-1:0] upk_axs_rsp_hdr;
  wire upk_axs_rsp_first;
  wire upk_axs_rsp_last;
  wire axs_upk_rsp_ready;
  wire upk_stm_st_valid;
  wire [CD_BEAT_W-1:0] upk_stm_st_data;
  wire [CD_SLOT_CNT_W-1:0] upk_stm_st_cnt;
  wire upk_stm_st_first;
  wire upk_stm_st_last;
  wire stm_upk_st_ready;
  wire upk_stm_raw_valid;
  wire [CD_BEAT_W-1:0] upk_stm_raw_data;
  wire [CD_SLOT_CNT_W-1:0] upk_stm_raw_cnt;
  wire upk_stm_raw_first;
  wire upk_stm_raw_last;
  wire stm_upk_raw_ready;
  wire upk_axs_b_valid;
  wire [CD_AXI_ID_W-1:0] upk_axs_b_id;
  wire [1:0] upk_axs_b_resp;
  wire [CD_AXI_USER_W-1:0] upk_axs_b_user;
  wire axs_upk_b_ready;

  // Packer, unpacker and credits
  wire pck_crd_use_valid;
  wire [CD_NUM_CLASSES-1:0] pck_crd_starved;
  wire [CD_NUM_CLASSES-1:0] pck_crd_busy;
  wire [CD_CLASS_W-1:0] pck_crd_use_class;
  wire [CD_MSG_LEN_W-1:0] pck_crd_use_slots;
  wire [CD_NUM_CLASSES*CD_CRD_SLOT_W-1:0] crd_pck_avail;
  wire [CD_NUM_CLASSES*CD_CRD_SLOT_W-1:0] crd_pck_avail_next;
  wire crd_pck_lm_valid;
  wire [CD_SLOT_W-1:0] crd_pck_lm_data;
  wire pck_crd_lm_ready;
  wire [CD_NUM_CLASSES-1:0] upk_crd_row_free;
  wire upk_crd_lm_valid;
  wire [CD_SLOT_W-1:0] upk_crd_lm_data;
  wire [CD_NUM_CLASSES*CD_CRD_W-1:0] crd_upk_limit;

  // Packer and unpacker to retry
  wire pck_rtx_valid;
  wire [CD_BEAT_W-1:0] pck_rtx_data;
  wire [CD_BEAT_IDX_W-1:0] pck_rtx_beat;
  wire rtx_pck_ready;
  wire pck_rtx_pending;
  wire rtx_upk_valid;
  wire [CD_BEAT_W-1:0] rtx_upk_data;
  wire [CD_BEAT_IDX_W-1:0] rtx_upk_beat;

  // Width change
  wire trn_pck_wlm_valid;
  wire [CD_SLOT_W-1:0] trn_pck_wlm_data;
  wire pck_trn_wlm_ready;
  wire pck_rtx_wlm;
  wire [8:0] pck_pwr_backlog;
  wire upk_trn_wlm_valid;
  wire [1:0] upk_trn_wlm_width;
  wire [7:0] upk_trn_wlm_epoch;
  wire [1:0] rtx_lan_width;
  wire rtx_trn_wlm_done;
  wire [1:0] pwr_trn_width;
  wire trn_pwr_narrow;

  // Credit fields in flit headers
  wire [CD_NUM_CLASSES*CD_CRD_W-1:0] crd_rtx_credits;
  wire [CD_NUM_CLASSES-1:0] crd_rtx_starved;
  wire crd_rtx_reclaim;
  wire crd_rtx_owed;
  wire rtx_crd_hdr_sent;
  wire rtx_crd_hdr_valid;
  wire [CD_NUM_CLASSES*CD_CRD_W-1:0] rtx_crd_credits;
  wire [CD_NUM_CLASSES-1:0] rtx_crd_starved;
  wire rtx_crd_reclaim;

  // Retry, FEC and lanes
  wire rtx_fec_valid;
  wire rtx_fec_sof;
  wire [CD_BEAT_W-1:0] rtx_fec_data;
  wire fec_rtx_ready;
  wire fec_lan_valid;
  wire [CD_BEAT_W-1:0] fec_lan_data;
  wire lan_fec_ready;
  wire lan_rtx_valid;
  wire [CD_BEAT_W-1:0] lan_rtx_data;
  wire lan_rtx_data_mode;
  wire fec_rtx_valid;
  wire [CD_BEAT_W-1:0] fec_rtx_data;
  wire fec_rtx_flit;
  wire [1:0] fec_rtx_beat;
  wire fec_rtx_end;
  wire fec_rtx_drop;
  wire fec_rtx_uncorr;
  wire [3:0] fec_rtx_corrected;
  // cd_rtx needs no path mark, because the verdict already says what to do
  /* verilator lint_off UNUSEDSIGNAL */
  wire fec_rtx_resend;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fec_reg_end;
  wire fec_reg_uncorr;
  wire [3:0] fec_reg_corrected;

  // FEC mode
  wire reg_trn_fec_en;
  wire trn_fec_on;
  wire [3:0] cfg_lt_thresh;

  // Training and lanes
  wire [2:0] trn_lan_tx_mode;
  wire [2:0] trn_lan_rx_mode;
  wire [CD_DATA_LANES*CD_LANE_IDX_W-1:0] trn_lan_tx_map;
  wire [CD_DATA_LANES*CD_LANE_IDX_W-1:0] trn_lan_rx_map;
  wire [1:0] trn_lan_tx_width;
  wire [1:0] trn_lan_tx_run_width;
  wire [1:0] trn_lan_rx_width;
  wire [CD_LANES-1:0] lan_trn_align_ok;
  wire [CD_LANES*CD_LANE_IDX_W-1:0] lan_trn_align_id;
  wire [CD_LANES-1:0] lan_trn_ltest_ok;
  wire lan_trn_ltest_done;
  wire lan_trn_deskew_ok;
  wire lan_trn_sync_ok;

  // Link state
  wire trn_link_up;
  wire trn_link_init;
  wire trn_link_lost;
  wire rtx_trn_retrain;

  // Sideband clients
  wire sbd_trn_valid;
  wire [CD_SB_MSG_W-1:0] sbd_trn_msg;
  wire trn_sbd_ready;
  wire trn_sbd_valid;
  wire [CD_SB_MSG_W-1:0] trn_sbd_msg;
  wire sbd_trn_ready;
  wire sbd_pwr_valid;
  wire [CD_SB_MSG_W-1:0] sbd_pwr_msg;
  wire pwr_sbd_ready;
  wire pwr_sbd_valid;
  wire [CD_SB_MSG_W-1:0] pwr_sbd_msg;
  wire sbd_pwr_ready;
  wire sbd_pwr_busy;
  wire sbd_pwr_req_start;
  wire [1:0] sbd_pwr_lost;
  wire sbd_reg_valid;
  wire [CD_SB_MSG_W-1:0] sbd_reg_msg;
  wire reg_sbd_ready;
  wire reg_sbd_valid;
  wire [CD_SB_MSG_W-1:0] reg_sbd_msg;
  wire sbd_reg_ready;
  wire sbd_up;
  wire sbd_reg_err;
  wire sbd_reg_lost;
  wire sbd_reg_flush;

  // Power
  wire [CD_LANES-1:0] trn_pwr_lane_en;
  wire pwr_trn_lanes_up;
  wire pwr_rtx_tx_on;
  wire pwr_trn_sleep;
  wire pwr_trn_wake;
  wire pwr_trn_hold;
  wire port_pwr_valid;
  wire rtx_pwr_tx_busy;
  wire pwr_port_block;
  wire axs_pwr_idle;
  wire axm_pwr_idle;
  wire stm_pwr_idle;
  wire pck_pwr_idle;
  wire upk_pwr_idle;
  wire crd_pwr_idle;
  wire rtx_pwr_idle;
  wire rtx_pwr_lm_replay;
  wire [1:0] pwr_reg_pstate;
  wire pwr_reg_wake_valid;
  wire [15:0] pwr_reg_wake_lat;

  // Configuration, link domain
  wire [1:0] cfg_width;
  wire cfg_spare_en;
  wire cfg_wpol_en;
  wire cfg_xmon_en;
  wire cfg_auto_train;
  wire cfg_train;
  wire cfg_retrain;
  wire cfg_disable;
  wire [CD_NUM_CLASSES*CD_CRD_W-1:0] cfg_crd_alloc;
  wire [CD_CRD_W-1:0] cfg_pool_cap;
  wire [CD_NUM_CLASSES*4-1:0] cfg_wrr;
  wire [15:0] cfg_replay_timeout;
  wire [7:0] cfg_ack_coalesce;
  wire [7:0] cfg_retrain_thresh;
  wire [15:0] cfg_crd_poll;
  wire [7:0] cfg_st_flush;
  wire [15:0] cfg_idle_timer;
  wire [15:0] cfg_wpol_window;
  wire [31:0] cfg_wpol_thr;

  // Configuration, auxiliary domain
  wire [1:0] cfg_qstate;
  wire cfg_standby_en;
  wire [15:0] cfg_qaccept_to;
  wire [15:0] cfg_qactive_idle;

  // Status and events
  wire [2:0] trn_reg_lstate;
  wire [1:0] trn_reg_tx_width;
  wire [1:0] trn_reg_rx_width;
  wire [CD_LANES-1:0] trn_reg_good;
  wire [CD_DATA_LANES*CD_LANE_IDX_W-1:0] trn_reg_rx_map;
  wire trn_reg_reversed;
  wire trn_reg_retrain;
  wire [CD_NUM_CLASSES-1:0] pck_reg_tx_msg;
  wire [CD_NUM_CLASSES-1:0] upk_reg_rx_msg;
  wire upk_reg_proto_err;
  wire upk_trn_fatal_err;
  wire [6:0] rtx_reg_evt;
  wire [CD_LANES-1:0] lan_reg_lane_err;
  wire axs_reg_slverr;
  wire stm_reg_cut;

  // Resets
  cd_rst_sync u_arst_sync (
      .clk      (aclk),
      .rst_in_n (arst_n),
      .rst_out_n(arst_sync_n)
  );

  assign lrst_raw_n = lrst_n & arst_n & ~pwr_lnk_hold;

  // A link reset is released only once the aclk side has seen it, so a short
  // pulse on lrst_n still reaches lnk_in_reset and the aclk half of every
  // crossing is in reset before the lclk half leaves it
  cd_rst_sync u_lrst_arst_sync (
      .clk      (lclk),
      .rst_in_n (arst_sync_n),
      .rst_out_n(lrst_arst_n)
  );

  cd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_lrst_seen_sync (
      .clk  (lclk),
      .rst_n(lrst_arst_n),
      .d    (lnk_in_reset_a),
      .q    (lrst_seen)
  );

  cd_rst_sync_hold u_lrst_sync (
      .clk       (lclk),
      .rst_in_n  (lrst_raw_n),
      .release_ok(lrst_seen),
      .rst_out_n (lrst_sync_n)
  );

  cd_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_lnk_rst_sync (
      .clk  (aclk),
      .rst_n(arst_sync_n),
      .d    (~lrst_sync_n),
      .q    (lnk_in_reset_a)
  );

  // Clock gates
  cd_clk_gate u_cg_core (
      .clk_in (lclk),
      .en     (pwr_core_clk_en),
      .test_en(cg_test_en),
      .clk_out(lclk_core)
  );

  cd_clk_gate u_cg_tx (
      .clk_in (lclk_core),
      .en     (pwr_tx_clk_en),
      .test_en(cg_test_en),
      .clk_out(lclk_tx)
  );

  // AXI4 subordinate
  cd_axs u_axs (
      .lclk             (lclk_core),
      .lrst_n           (lrst_sync_n),
      .s_axi_awid       (s_axi_awid),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awlen      (s_axi_awlen),
      .s_axi_awsize     (s_axi_awsize),
      .s_axi_awburst    (s_axi_awburst),
      .s_axi_awlock     (s_axi_awlock),
      .s_axi_awcache    (s_axi_awcache),
      .s_axi_awprot     (s_axi_awprot),
      .s_axi_awqos      (s_axi_awqos),
      .s_axi_awregion   (s_axi_awregion),
      .s_axi_awuser     (s_axi_awuser),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_wlast      (s_axi_wlast),
      .s_axi_wuser      (s_axi_wuser),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_buser      (s_axi_buser),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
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
      .axs_pck_wr_valid (axs_pck_wr_valid),
      .axs_pck_wr_data  (axs_pck_wr_data),
      .axs_pck_wr_cnt   (axs_pck_wr_cnt),
      .axs_pck_wr_last  (axs_pck_wr_last),
      .axs_pck_wr_len   (axs_pck_wr_len),
      .pck_axs_wr_ready (pck_axs_wr_ready),
      .axs_pck_wr_next_valid(axs_pck_wr_next_valid),
      .axs_pck_wr_next_data(axs_pck_wr_next_data),
      .axs_pck_wr_next_cnt(axs_pck_wr_next_cnt),
      .axs_pck_wr_next_last(axs_pck_wr_next_last),
      .axs_pck_wr_next_len(axs_pck_wr_next_len),
      .pck_axs_wr_next_ready(pck_axs_wr_next_ready),
      .axs_pck_wr_busy(axs_pck_wr_busy),
      .upk_axs_rsp_valid(upk_axs_rsp_valid),
      .upk_axs_rsp_data (upk_axs_rsp_data),
      .upk_axs_rsp_cnt  (upk_axs_rsp_cnt),
      .upk_axs_rsp_hdr  (upk_axs_rsp_hdr),
      .upk_axs_rsp_first(upk_axs_rsp_first),
      .upk_axs_rsp_last (upk_axs_rsp_last),
      .axs_upk_rsp_ready(axs_upk_rsp_ready),
      .upk_axs_b_valid  (upk_axs_b_valid),
      .upk_axs_b_id     (upk_axs_b_id),
      .upk_axs_b_resp   (upk_axs_b_resp),
      .upk_axs_b_user   (upk_axs_b_user),
      .axs_upk_b_ready  (axs_upk_b_ready),
      .trn_link_up      (trn_link_up),
      .trn_link_lost    (trn_link_lost),
      .pwr_port_block   (pwr_port_block),
      .axs_pwr_idle     (axs_pwr_idle),
      .axs_reg_slverr   (axs_reg_slverr)
  );

  // AXI4 manager
  cd_axm u_axm (
      .lclk             (lclk_core),
      .lrst_n           (lrst_sync_n),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awregion   (m_axi_awregion),
      .m_axi_awuser     (m_axi_awuser),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wuser      (m_axi_wuser),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_buser      (m_axi_buser),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arqos      (m_axi_arqos),
      .m_axi_arregion   (m_axi_arregion),
      .m_axi_aruser     (m_axi_aruser),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_ruser      (m_axi_ruser),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .upk_axm_rd_valid (upk_axm_rd_valid),
      .upk_axm_rd_data  (upk_axm_rd_data),
      .upk_axm_rd_cnt   (upk_axm_rd_cnt),
      .upk_axm_rd_first (upk_axm_rd_first),
      .upk_axm_rd_last  (upk_axm_rd_last),
      .axm_upk_rd_ready (axm_upk_rd_ready),
      .upk_axm_wr_valid (upk_axm_wr_valid),
      .upk_axm_wr_data  (upk_axm_wr_data),
      .upk_axm_wr_cnt   (upk_axm_wr_cnt),
      .upk_axm_wr_first (upk_axm_wr_first),
      .upk_axm_wr_last  (upk_axm_wr_last),
      .axm_upk_wr_ready (axm_upk_wr_ready),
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
      .axm_pck_rsp_busy(axm_pck_rsp_busy),
      .axm_pck_b_valid  (axm_pck_b_valid),
      .axm_pck_b_data   (axm_pck_b_data),
      .pck_axm_b_ready  (pck_axm_b_ready),
      .trn_link_up      (trn_link_up),
      .trn_link_lost    (trn_link_lost),
      .cfg_xmon_en      (cfg_xmon_en),
      .axm_pwr_idle     (axm_pwr_idle)
  );

  // Stream and raw flit adapter
  cd_stm u_stm (
      .lclk             (lclk_core),
      .lrst_n           (lrst_sync_n),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tid       (s_axis_tid),
      .s_axis_tdest     (s_axis_tdest),
      .s_axis_tuser     (s_axis_tuser),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tid       (m_axis_tid),
      .m_axis_tdest     (m_axis_tdest),
      .m_axis_tuser     (m_axis_tuser),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .s_flit_data      (s_flit_data),
      .s_flit_valid     (s_flit_valid),
      .s_flit_ready     (s_flit_ready),
      .m_flit_data      (m_flit_data),
      .m_flit_last      (m_flit_last),
      .m_flit_valid     (m_flit_valid),
      .m_flit_ready     (m_flit_ready),
      .stm_pck_st_valid (stm_pck_st_valid),
      .stm_pck_st_data  (stm_pck_st_data),
      .stm_pck_st_cnt   (stm_pck_st_cnt),
      .stm_pck_st_last  (stm_pck_st_last),
      .stm_pck_st_len   (stm_pck_st_len),
      .pck_stm_st_ready (pck_stm_st_ready),
      .stm_pck_st_next_valid(stm_pck_st_next_valid),
      .stm_pck_st_next_data(stm_pck_st_next_data),
      .stm_pck_st_next_cnt(stm_pck_st_next_cnt),
      .stm_pck_st_next_last(stm_pck_st_next_last),
      .stm_pck_st_next_len(stm_pck_st_next_len),
      .pck_stm_st_next_ready(pck_stm_st_next_ready),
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
      .stm_pck_st_busy(stm_pck_st_busy),
      .stm_pck_raw_busy(stm_pck_raw_busy),
      .upk_stm_st_valid (upk_stm_st_valid),
      .upk_stm_st_data  (upk_stm_st_data),
      .upk_stm_st_cnt   (upk_stm_st_cnt),
      .upk_stm_st_first (upk_stm_st_first),
      .upk_stm_st_last  (upk_stm_st_last),
      .stm_upk_st_ready (stm_upk_st_ready),
      .upk_stm_raw_valid(upk_stm_raw_valid),
      .upk_stm_raw_data (upk_stm_raw_data),
      .upk_stm_raw_cnt  (upk_stm_raw_cnt),
      .upk_stm_raw_first(upk_stm_raw_first),
      .upk_stm_raw_last (upk_stm_raw_last),
      .stm_upk_raw_ready(stm_upk_raw_ready),
      .trn_link_lost    (trn_link_lost),
      .pwr_port_block   (pwr_port_block),
      .cfg_st_flush     (cfg_st_flush),
      .stm_pwr_idle     (stm_pwr_idle),
      .stm_reg_cut      (stm_reg_cut)
  );

  // Flit packer
  cd_pck u_pck (
      .lclk             (lclk_core),
      .lrst_n           (lrst_sync_n),
      .axs_pck_rd_valid (axs_pck_rd_valid),
      .axs_pck_rd_data  (axs_pck_rd_data),
      .axs_pck_rd_cnt   (axs_pck_rd_cnt),
      .axs_pck_rd_last  (axs_pck_rd_last),
      .axs_pck_rd_len   (axs_pck_rd_len),
      .pck_axs_rd_ready (pck_axs_rd_ready),
      .axs_pck_wr_valid (axs_pck_wr_valid),
      .axs_pck_wr_data  (axs_pck_wr_data),
      .axs_pck_wr_cnt   (axs_pck_wr_cnt),
      .axs_pck_wr_last  (axs_pck_wr_last),
      .axs_pck_wr_len   (axs_pck_wr_len),
      .pck_axs_wr_ready (pck_axs_wr_ready),
      .axs_pck_wr_next_valid(axs_pck_wr_next_valid),
      .axs_pck_wr_next_data(axs_pck_wr_next_data),
      .axs_pck_wr_next_cnt(axs_pck_wr_next_cnt),
      .axs_pck_wr_next_last(axs_pck_wr_next_last),
      .axs_pck_wr_next_len(axs_pck_wr_next_len),
      .pck_axs_wr_next_ready(pck_axs_wr_next_ready),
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
      .axm_pck_b_valid  (axm_pck_b_valid),
      .axm_pck_b_data   (axm_pck_b_data),
      .pck_axm_b_ready  (pck_axm_b_ready),
      .stm_pck_st_valid (stm_pck_st_valid),
      .stm_pck_st_data  (stm_pck_st_data),
      .stm_pck_st_cnt   (stm_pck_st_cnt),
      .stm_pck_st_last  (stm_pck_st_last),
      .stm_pck_st_len   (stm_pck_st_len),
      .pck_stm_st_ready (pck_stm_st_ready),
      .stm_pck_st_next_valid(stm_pck_st_next_valid),
      .stm_pck_st_next_data(stm_pck_st_next_data),
      .stm_pck_st_next_cnt(stm_pck_st_next_cnt),
      .stm_pck_st_next_last(stm_pck_st_next_last),
      .stm_pck_st_next_len(stm_pck_st_next_len),
      .pck_stm_st_next_ready(pck_stm_st_next_ready),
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
      .axs_pck_wr_busy(axs_pck_wr_busy),
      .axm_pck_rsp_busy(axm_pck_rsp_busy),
      .stm_pck_st_busy(stm_pck_st_busy),
      .stm_pck_raw_busy(stm_pck_raw_busy),
      .crd_pck_lm_valid (crd_pck_lm_valid),
      .crd_pck_lm_data  (crd_pck_lm_data),
      .pck_crd_lm_ready (pck_crd_lm_ready),
      .trn_pck_wlm_valid(trn_pck_wlm_valid),
      .trn_pck_wlm_data (trn_pck_wlm_data),
      .pck_trn_wlm_ready(pck_trn_wlm_ready),
      .crd_pck_avail    (crd_pck_avail),
      .crd_pck_avail_next(crd_pck_avail_next),
      .pck_crd_use_valid(pck_crd_use_valid),
      .pck_crd_use_class(pck_crd_use_class),
      .pck_crd_use_slots(pck_crd_use_slots),
      .pck_crd_starved  (pck_crd_starved),
      .pck_crd_busy     (pck_crd_busy),
      .pck_rtx_valid    (pck_rtx_valid),
      .pck_rtx_data     (pck_rtx_data),
      .pck_rtx_beat     (pck_rtx_beat),
      .pck_rtx_wlm      (pck_rtx_wlm),
      .pck_rtx_pending  (pck_rtx_pending),
      .rtx_pck_ready    (rtx_pck_ready),
      .trn_link_up      (trn_link_up),
      .trn_link_init    (trn_link_init),
      .trn_fec_on       (trn_fec_on),
      .cfg_wrr          (cfg_wrr),
      .pck_pwr_idle     (pck_pwr_idle),
      .pck_pwr_backlog  (pck_pwr_backlog),
      .pck_reg_tx_msg   (pck_reg_tx_msg)
  );

  // Flit unpacker
  cd_upk u_upk (
      .lclk             (lclk_core),
      .lrst_n           (lrst_sync_n),
      .rtx_upk_valid    (rtx_upk_valid),
      .rtx_upk_data     (rtx_upk_data),
      .rtx_upk_beat     (rtx_upk_beat),
      .upk_axm_rd_valid (upk_axm_rd_valid),
      .upk_axm_rd_data  (upk_axm_rd_data),
      .upk_axm_rd_cnt   (upk_axm_rd_cnt),
      .upk_axm_rd_first (upk_axm_rd_first),
      .upk_axm_rd_last  (upk_axm_rd_last),
      .axm_upk_rd_ready (axm_upk_rd_ready),
      .upk_axm_wr_valid (upk_axm_wr_valid),
      .upk_axm_wr_data  (upk_axm_wr_data),
      .upk_axm_wr_cnt   (upk_axm_wr_cnt),
      .upk_axm_wr_first (upk_axm_wr_first),
      .upk_axm_wr_last  (upk_axm_wr_last),
      .axm_upk_wr_ready (axm_upk_wr_ready),
      .upk_axs_rsp_valid(upk_axs_rsp_valid),
      .upk_axs_rsp_data (upk_axs_rsp_data),
      .upk_axs_rsp_cnt  (upk_axs_rsp_cnt),
      .upk_axs_rsp_hdr  (upk_axs_rsp_hdr),
      .upk_axs_rsp_first(upk_axs_rsp_first),
      .upk_axs_rsp_last (upk_axs_rsp_last),
      .axs_upk_rsp_ready(axs_upk_rsp_ready),
      .upk_stm_st_valid (upk_stm_st_valid),
      .upk_stm_st_data  (upk_stm_st_data),
      .upk_stm_st_cnt   (upk_stm_st_cnt),
      .upk_stm_st_first (upk_stm_st_first),
      .upk_stm_st_last  (upk_stm_st_last),
      .stm_upk_st_ready (stm_upk_st_ready),
      .upk_stm_raw_valid(upk_stm_raw_valid),
      .upk_stm_raw_data (upk_stm_raw_data),
      .upk_stm_raw_cnt  (upk_stm_raw_cnt),
      .upk_stm_raw_first(upk_stm_raw_first),
      .upk_stm_raw_last (upk_stm_raw_last),
      .stm_upk_raw_ready(stm_upk_raw_ready),
      .upk_axs_b_valid  (upk_axs_b_valid),
      .upk_axs_b_id     (upk_axs_b_id),
      .upk_axs_b_resp   (upk_axs_b_resp),
      .upk_axs_b_user   (upk_axs_b_user),
      .axs_upk_b_ready  (axs_upk_b_ready),
      .upk_crd_row_free (upk_crd_row_free),
      .upk_crd_lm_valid (upk_crd_lm_valid),
      .upk_crd_lm_data  (upk_crd_lm_data),
      .crd_upk_limit    (crd_upk_limit),
      .upk_trn_wlm_valid(upk_trn_wlm_valid),
      .upk_trn_wlm_width(upk_trn_wlm_width),
      .upk_trn_wlm_epoch(upk_trn_wlm_epoch),
      .trn_link_up      (trn_link_up),
      .trn_link_init    (trn_link_init),
      .trn_fec_on       (trn_fec_on),
      .upk_pwr_idle     (upk_pwr_idle),
      .upk_reg_rx_msg   (upk_reg_rx_msg),
      .upk_reg_proto_err(upk_reg_proto_err),
      .upk_trn_fatal_err(upk_trn_fatal_err)
  );

  // Credits
  cd_crd u_crd (
      .lclk             (lclk_core),
      .lrst_n           (lrst_sync_n),
      .pck_crd_use_valid(pck_crd_use_valid),
      .pck_crd_use_class(pck_crd_use_class),
      .pck_crd_use_slots(pck_crd_use_slots),
      .pck_crd_starved  (pck_crd_starved),
      .pck_crd_busy     (pck_crd_busy),
      .crd_pck_avail    (crd_pck_avail),
      .crd_pck_avail_next(crd_pck_avail_next),
      .crd_pck_lm_valid (crd_pck_lm_valid),
      .crd_pck_lm_data  (crd_pck_lm_data),
      .pck_crd_lm_ready (pck_crd_lm_ready),
      .upk_crd_row_free (upk_crd_row_free),
      .upk_crd_lm_valid (upk_crd_lm_valid),
      .upk_crd_lm_data  (upk_crd_lm_data),
      .crd_upk_limit    (crd_upk_limit),
      .crd_rtx_credits  (crd_rtx_credits),
      .crd_rtx_starved  (crd_rtx_starved),
      .crd_rtx_reclaim  (crd_rtx_reclaim),
      .crd_rtx_owed     (crd_rtx_owed),
      .rtx_crd_hdr_sent (rtx_crd_hdr_sent),
      .rtx_crd_hdr_valid(rtx_crd_hdr_valid),
      .rtx_crd_credits  (rtx_crd_credits),
      .rtx_crd_starved  (rtx_crd_starved),
      .rtx_crd_reclaim  (rtx_crd_reclaim),
      .trn_link_init    (trn_link_init),
      .cfg_crd_alloc    (cfg_crd_alloc),
      .cfg_pool_cap     (cfg_pool_cap),
      .cfg_crd_poll     (cfg_crd_poll),
      .cfg_ack_coalesce (cfg_ack_coalesce),
      .crd_pwr_idle     (crd_pwr_idle)
  );

  // Retry
  cd_rtx u_rtx (
      .lclk              (lclk_core),
      .lrst_n            (lrst_sync_n),
      .pck_rtx_valid     (pck_rtx_valid),
      .pck_rtx_data      (pck_rtx_data),
      .pck_rtx_beat      (pck_rtx_beat),
      .pck_rtx_pending   (pck_rtx_pending),
      .rtx_pck_ready     (rtx_pck_ready),
      .rtx_upk_valid     (rtx_upk_valid),
      .rtx_upk_data      (rtx_upk_data),
      .rtx_upk_beat      (rtx_upk_beat),
      .crd_rtx_credits   (crd_rtx_credits),
      .crd_rtx_starved   (crd_rtx_starved),
      .crd_rtx_reclaim   (crd_rtx_reclaim),
      .crd_rtx_owed      (crd_rtx_owed),
      .rtx_crd_hdr_sent  (rtx_crd_hdr_sent),
      .rtx_crd_hdr_valid (rtx_crd_hdr_valid),
      .rtx_crd_credits   (rtx_crd_credits),
      .rtx_crd_starved   (rtx_crd_starved),
      .rtx_crd_reclaim   (rtx_crd_reclaim),
      .rtx_lan_valid     (rtx_fec_valid),
      .rtx_lan_data      (rtx_fec_data),
      .rtx_fec_sof       (rtx_fec_sof),
      .lan_rtx_ready     (fec_rtx_ready),
      .lan_rtx_valid     (lan_rtx_valid),
      .lan_rtx_data      (lan_rtx_data),
      .lan_rtx_data_mode (lan_rtx_data_mode),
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
      .trn_fec_on        (trn_fec_on),
      .rtx_trn_retrain   (rtx_trn_retrain),
      .pwr_rtx_tx_on     (pwr_rtx_tx_on),
      .rtx_pwr_tx_busy   (rtx_pwr_tx_busy),
      .rtx_pwr_idle      (rtx_pwr_idle),
      .rtx_pwr_lm_replay (rtx_pwr_lm_replay),
      .pck_rtx_wlm       (pck_rtx_wlm),
      .rtx_lan_width     (rtx_lan_width),
      .trn_rtx_width     (trn_lan_tx_width),
      .rtx_trn_wlm_done  (rtx_trn_wlm_done),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_ack_coalesce  (cfg_ack_coalesce),
      .cfg_retrain_thresh(cfg_retrain_thresh),
      .rtx_reg_evt       (rtx_reg_evt),
      .rtx_reg_fec_end   (fec_reg_end),
      .rtx_reg_fec_uncorr(fec_reg_uncorr),
      .rtx_reg_fec_corrected(fec_reg_corrected)
  );

  // FEC between retry and lanes
  cd_fec u_fec (
      .lclk             (lclk_core),
      .lrst_n           (lrst_sync_n),
      .cfg_fec_en       (trn_fec_on),
      .trn_link_up      (trn_link_up),
      .rtx_fec_valid    (rtx_fec_valid),
      .rtx_fec_sof      (rtx_fec_sof),
      .rtx_fec_data     (rtx_fec_data),
      .fec_rtx_ready    (fec_rtx_ready),
      .fec_lan_valid    (fec_lan_valid),
      .fec_lan_data     (fec_lan_data),
      .lan_fec_ready    (lan_fec_ready),
      .lan_fec_valid    (lan_rtx_valid),
      .lan_fec_data     (lan_rtx_data),
      .lan_fec_data_mode(lan_rtx_data_mode),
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

  // Lanes
  cd_lan u_lan (
      .lclk              (lclk_core),
      .tclk              (lclk_tx),
      .lrst_n            (lrst_sync_n),
      .phy_tx_data       (phy_tx_data),
      .phy_rx_data       (phy_rx_data),
      .phy_rx_eidle      (phy_rx_eidle),
      .rtx_lan_valid     (fec_lan_valid),
      .rtx_lan_data      (fec_lan_data),
      .rtx_lan_width     (rtx_lan_width),
      .lan_rtx_ready     (lan_fec_ready),
      .lan_rtx_valid     (lan_rtx_valid),
      .lan_rtx_data      (lan_rtx_data),
      .lan_rtx_data_mode (lan_rtx_data_mode),
      .trn_fec_on        (trn_fec_on),
      .cfg_lt_thresh     (cfg_lt_thresh),
      .pwr_rtx_tx_on     (pwr_rtx_tx_on),
      .trn_lan_tx_mode   (trn_lan_tx_mode),
      .trn_lan_rx_mode   (trn_lan_rx_mode),
      .trn_lan_tx_map    (trn_lan_tx_map),
      .trn_lan_rx_map    (trn_lan_rx_map),
      .trn_lan_tx_width  (trn_lan_tx_width),
      .trn_lan_tx_run_width(trn_lan_tx_run_width),
      .trn_lan_rx_width  (trn_lan_rx_width),
      .lan_trn_align_ok  (lan_trn_align_ok),
      .lan_trn_align_id  (lan_trn_align_id),
      .lan_trn_ltest_ok  (lan_trn_ltest_ok),
      .lan_trn_ltest_done(lan_trn_ltest_done),
      .lan_trn_deskew_ok (lan_trn_deskew_ok),
      .lan_trn_sync_ok   (lan_trn_sync_ok),
      .lan_reg_lane_err  (lan_reg_lane_err)
  );

  // Training and link state
  cd_trn u_trn (
      .lclk              (lclk_core),
      .lrst_n            (lrst_sync_n),
      .trn_lan_tx_mode   (trn_lan_tx_mode),
      .trn_lan_rx_mode   (trn_lan_rx_mode),
      .trn_lan_tx_map    (trn_lan_tx_map),
      .trn_lan_rx_map    (trn_lan_rx_map),
      .trn_lan_tx_width  (trn_lan_tx_width),
      .trn_lan_tx_run_width(trn_lan_tx_run_width),
      .trn_lan_rx_width  (trn_lan_rx_width),
      .lan_trn_align_ok  (lan_trn_align_ok),
      .lan_trn_align_id  (lan_trn_align_id),
      .lan_trn_ltest_ok  (lan_trn_ltest_ok),
      .lan_trn_ltest_done(lan_trn_ltest_done),
      .lan_trn_deskew_ok (lan_trn_deskew_ok),
      .lan_trn_sync_ok   (lan_trn_sync_ok),
      .sbd_trn_valid     (sbd_trn_valid),
      .sbd_trn_msg       (sbd_trn_msg),
      .trn_sbd_ready     (trn_sbd_ready),
      .trn_sbd_valid     (trn_sbd_valid),
      .trn_sbd_msg       (trn_sbd_msg),
      .sbd_trn_ready     (sbd_trn_ready),
      .trn_pwr_lane_en   (trn_pwr_lane_en),
      .pwr_trn_lanes_up  (pwr_trn_lanes_up),
      .pwr_trn_sleep     (pwr_trn_sleep),
      .pwr_trn_wake      (pwr_trn_wake),
      .pwr_trn_hold      (pwr_trn_hold),
      .trn_link_up       (trn_link_up),
      .trn_link_init     (trn_link_init),
      .trn_link_lost     (trn_link_lost),
      .rtx_trn_retrain   (rtx_trn_retrain),
      .upk_trn_fatal_err (upk_trn_fatal_err),
      .pwr_trn_width     (pwr_trn_width),
      .trn_pwr_narrow    (trn_pwr_narrow),
      .trn_pck_wlm_valid (trn_pck_wlm_valid),
      .trn_pck_wlm_data  (trn_pck_wlm_data),
      .pck_trn_wlm_ready (pck_trn_wlm_ready),
      .upk_trn_wlm_valid (upk_trn_wlm_valid),
      .upk_trn_wlm_width (upk_trn_wlm_width),
      .upk_trn_wlm_epoch (upk_trn_wlm_epoch),
      .rtx_trn_wlm_done  (rtx_trn_wlm_done),
      .cfg_width         (cfg_width),
      .cfg_spare_en      (cfg_spare_en),
      .reg_trn_fec_en    (reg_trn_fec_en),
      .trn_fec_on        (trn_fec_on),
      .cfg_auto_train    (cfg_auto_train),
      .cfg_train         (cfg_train),
      .cfg_retrain       (cfg_retrain),
      .cfg_disable       (cfg_disable),
      .trn_reg_lstate    (trn_reg_lstate),
      .trn_reg_tx_width  (trn_reg_tx_width),
      .trn_reg_rx_width  (trn_reg_rx_width),
      .trn_reg_good      (trn_reg_good),
      .trn_reg_rx_map    (trn_reg_rx_map),
      .trn_reg_reversed  (trn_reg_reversed),
      .trn_reg_retrain   (trn_reg_retrain)
  );

  // Sideband
  cd_sbd u_sbd (
      .aclk          (aclk),
      .arst_n        (arst_sync_n),
      .lclk          (lclk_core),
      .lrst_n        (lrst_sync_n),
      .lnk_in_reset  (lnk_in_reset_a),
      .pwr_lnk_hold  (pwr_lnk_hold),
      .sb_tx_clk     (sb_tx_clk),
      .sb_tx_data    (sb_tx_data),
      .sb_rx_clk     (sb_rx_clk),
      .sb_rx_data    (sb_rx_data),
      .sbd_trn_valid (sbd_trn_valid),
      .sbd_trn_msg   (sbd_trn_msg),
      .trn_sbd_ready (trn_sbd_ready),
      .trn_sbd_valid (trn_sbd_valid),
      .trn_sbd_msg   (trn_sbd_msg),
      .sbd_trn_ready (sbd_trn_ready),
      .sbd_pwr_valid (sbd_pwr_valid),
      .sbd_pwr_msg   (sbd_pwr_msg),
      .pwr_sbd_ready (pwr_sbd_ready),
      .pwr_sbd_valid (pwr_sbd_valid),
      .pwr_sbd_msg   (pwr_sbd_msg),
      .sbd_pwr_ready (sbd_pwr_ready),
      .sbd_reg_valid (sbd_reg_valid),
      .sbd_reg_msg   (sbd_reg_msg),
      .reg_sbd_ready (reg_sbd_ready),
      .reg_sbd_valid (reg_sbd_valid),
      .reg_sbd_msg   (reg_sbd_msg),
      .sbd_reg_ready (sbd_reg_ready),
      .sbd_pwr_busy  (sbd_pwr_busy),
      .sbd_pwr_req_start(sbd_pwr_req_start),
      .sbd_pwr_lost  (sbd_pwr_lost),
      .sbd_up        (sbd_up),
      .sbd_reg_err   (sbd_reg_err),
      .sbd_reg_lost  (sbd_reg_lost),
      .sbd_reg_flush (sbd_reg_flush)
  );

  // Power controller
  assign port_pwr_valid = s_axi_awvalid | s_axi_wvalid | s_axi_arvalid | s_axis_tvalid |
      s_flit_valid;

  cd_pwr u_pwr (
      .aclk              (aclk),
      .arst_n            (arst_sync_n),
      .lclk              (lclk),
      .lrst_n            (lrst_sync_n),
      .lnk_in_reset      (lnk_in_reset_a),
      .port_pwr_valid    (port_pwr_valid),
      .qreqn             (qreqn),
      .qacceptn          (qacceptn),
      .qdeny             (qdeny),
      .qactive           (qactive),
      .phy_pwr_req       (phy_pwr_req),
      .phy_pwr_ack       (phy_pwr_ack),
      .phy_pll_lock      (phy_pll_lock),
      .pwr_core_clk_en   (pwr_core_clk_en),
      .pwr_tx_clk_en     (pwr_tx_clk_en),
      .pwr_lnk_hold      (pwr_lnk_hold),
      .link_pwr_en       (link_pwr_en),
      .trn_pwr_lane_en   (trn_pwr_lane_en),
      .pwr_trn_lanes_up  (pwr_trn_lanes_up),
      .pwr_trn_sleep     (pwr_trn_sleep),
      .pwr_trn_wake      (pwr_trn_wake),
      .pwr_trn_hold      (pwr_trn_hold),
      .trn_link_up       (trn_link_up),
      .cfg_retrain       (cfg_retrain),
      .rtx_pwr_retrain   (rtx_trn_retrain),
      .pwr_rtx_tx_on     (pwr_rtx_tx_on),
      .rtx_pwr_tx_busy   (rtx_pwr_tx_busy),
      .rtx_pwr_flit_sent (rtx_reg_evt[0]),
      .rtx_pwr_flit_acc  (rtx_reg_evt[1]),
      .rtx_pwr_lm_replay (rtx_pwr_lm_replay),
      .pck_pwr_wlm       (pck_rtx_wlm),
      .rtx_pwr_new_ready (rtx_pck_ready),
      .upk_pwr_wlm       (upk_trn_wlm_valid),
      .pck_pwr_backlog   (pck_pwr_backlog),
      .trn_pwr_narrow    (trn_pwr_narrow),
      .trn_pwr_tx_width  (trn_reg_tx_width),
      .trn_pwr_rx_width  (trn_reg_rx_width),
      .pwr_trn_width     (pwr_trn_width),
      .pwr_port_block    (pwr_port_block),
      .axs_pwr_idle      (axs_pwr_idle),
      .axm_pwr_idle      (axm_pwr_idle),
      .stm_pwr_idle      (stm_pwr_idle),
      .pck_pwr_idle      (pck_pwr_idle),
      .upk_pwr_idle      (upk_pwr_idle),
      .crd_pwr_idle      (crd_pwr_idle),
      .rtx_pwr_idle      (rtx_pwr_idle),
      .sbd_pwr_valid     (sbd_pwr_valid),
      .sbd_pwr_msg       (sbd_pwr_msg),
      .pwr_sbd_ready     (pwr_sbd_ready),
      .pwr_sbd_valid     (pwr_sbd_valid),
      .pwr_sbd_msg       (pwr_sbd_msg),
      .sbd_pwr_ready     (sbd_pwr_ready),
      .sbd_pwr_busy      (sbd_pwr_busy),
      .sbd_pwr_req_start (sbd_pwr_req_start),
      .sbd_pwr_lost      (sbd_pwr_lost),
      .cfg_wpol_en       (cfg_wpol_en),
      .cfg_idle_timer    (cfg_idle_timer),
      .cfg_wpol_window   (cfg_wpol_window),
      .cfg_wpol_thr      (cfg_wpol_thr),
      .cfg_qstate        (cfg_qstate),
      .cfg_standby_en    (cfg_standby_en),
      .cfg_qaccept_to    (cfg_qaccept_to),
      .cfg_qactive_idle  (cfg_qactive_idle),
      .pwr_reg_pstate    (pwr_reg_pstate),
      .pwr_reg_wake_valid(pwr_reg_wake_valid),
      .pwr_reg_wake_lat  (pwr_reg_wake_lat)
  );

  // Registers
  cd_reg u_reg (
      .aclk              (aclk),
      .arst_n            (arst_sync_n),
      .lclk              (lclk),
      .lrst_n            (lrst_sync_n),
      .lnk_in_reset      (lnk_in_reset_a),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .sbd_reg_valid     (sbd_reg_valid),
      .sbd_reg_msg       (sbd_reg_msg),
      .reg_sbd_ready     (reg_sbd_ready),
      .reg_sbd_valid     (reg_sbd_valid),
      .reg_sbd_msg       (reg_sbd_msg),
      .sbd_reg_ready     (sbd_reg_ready),
      .cfg_width         (cfg_width),
      .cfg_spare_en      (cfg_spare_en),
      .cfg_wpol_en       (cfg_wpol_en),
      .cfg_xmon_en       (cfg_xmon_en),
      .cfg_auto_train    (cfg_auto_train),
      .cfg_train         (cfg_train),
      .cfg_retrain       (cfg_retrain),
      .cfg_disable       (cfg_disable),
      .cfg_crd_alloc     (cfg_crd_alloc),
      .cfg_pool_cap      (cfg_pool_cap),
      .cfg_wrr           (cfg_wrr),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_ack_coalesce  (cfg_ack_coalesce),
      .cfg_retrain_thresh(cfg_retrain_thresh),
      .cfg_crd_poll      (cfg_crd_poll),
      .cfg_st_flush      (cfg_st_flush),
      .cfg_idle_timer    (cfg_idle_timer),
      .cfg_wpol_window   (cfg_wpol_window),
      .cfg_wpol_thr      (cfg_wpol_thr),
      .cfg_qstate        (cfg_qstate),
      .cfg_standby_en    (cfg_standby_en),
      .cfg_qaccept_to    (cfg_qaccept_to),
      .cfg_qactive_idle  (cfg_qactive_idle),
      .reg_trn_fec_en    (reg_trn_fec_en),
      .cfg_lt_thresh     (cfg_lt_thresh),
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
      .pwr_reg_pstate    (pwr_reg_pstate),
      .pwr_reg_wake_valid(pwr_reg_wake_valid),
      .pwr_reg_wake_lat  (pwr_reg_wake_lat),
      .pwr_reg_clk_en    (pwr_core_clk_en | cg_test_en),
      .sbd_up            (sbd_up),
      .sbd_reg_err       (sbd_reg_err),
      .sbd_reg_lost      (sbd_reg_lost),
      .sbd_reg_flush     (sbd_reg_flush)
  );

endmodule
