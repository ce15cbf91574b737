// Flit unpacker. Accepted data flit payloads are parsed into messages, and the
// slots of each class are packed densely through a staging row into 64-byte
// rows of the receive SRAM, linked per class. Five readers share the SRAM read
// port and deliver whole messages to their consumers, and B responses and
// credit-release LMs bypass the rows.

module cd_upk (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         rtx_upk_valid,
    input  wire [511:0] rtx_upk_data,
    input  wire [  1:0] rtx_upk_beat,
    output wire         upk_axm_rd_valid,
    output wire [511:0] upk_axm_rd_data,
    output wire [  2:0] upk_axm_rd_cnt,
    output wire         upk_axm_rd_first,
    output wire         upk_axm_rd_last,
    input  wire         axm_upk_rd_ready,
    output wire         upk_axm_wr_valid,
    output wire [511:0] upk_axm_wr_data,
    output wire [  2:0] upk_axm_wr_cnt,
    output wire         upk_axm_wr_first,
    output wire         upk_axm_wr_last,
    input  wire         axm_upk_wr_ready,
    output wire         upk_axs_rsp_valid,
    output wire [511:0] upk_axs_rsp_data,
    output wire [  2:0] upk_axs_rsp_cnt,
    output wire [127:0] upk_axs_rsp_hdr,
    output wire         upk_axs_rsp_first,
    output wire         upk_axs_rsp_last,
    input  wire         axs_upk_rsp_ready,
    output wire         upk_stm_st_valid,
    output wire [511:0] upk_stm_st_data,
    output wire [  2:0] upk_stm_st_cnt,
    output wire         upk_stm_st_first,
    output wire         upk_stm_st_last,
    input  wire         stm_upk_st_ready,
    output wire         upk_stm_raw_valid,
    output wire [511:0] upk_stm_raw_data,
    output wire [  2:0] upk_stm_raw_cnt,
    output wire         upk_stm_raw_first,
    output wire         upk_stm_raw_last,
    input  wire         stm_upk_raw_ready,
    output wire         upk_axs_b_valid,
    output wire [  7:0] upk_axs_b_id,
    output wire [  1:0] upk_axs_b_resp,
    output wire [  7:0] upk_axs_b_user,
    input  wire         axs_upk_b_ready,
    output wire [  4:0] upk_crd_row_free,
    output wire         upk_crd_lm_valid,
    output wire [127:0] upk_crd_lm_data,
    input  wire [ 39:0] crd_upk_limit,
    output wire         upk_trn_wlm_valid,
    output wire [  1:0] upk_trn_wlm_width,
    output wire [  7:0] upk_trn_wlm_epoch,
    input  wire         trn_link_up,
    input  wire         trn_link_init,
    input  wire         trn_fec_on,
    output wire         upk_pwr_idle,
    output reg  [  4:0] upk_reg_rx_msg,
    output reg          upk_reg_proto_err,
    output reg          upk_trn_fatal_err
);

  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"
  `include "cd_upk_defs.vh"

  localparam integer CLASSES = CD_NUM_CLASSES;
  localparam integer ROW_W = CD_BEAT_W;
  localparam integer OCC_W = UPK_RDR_OCC_W;

  // Parser and staging rows
  wire [CLASSES*ROW_W-1:0] upk_stg_data;
  wire [CLASSES*UPK_FILL_W-1:0] upk_stg_fill;
  wire [CLASSES-1:0] upk_pend_zero;
  wire upk_wq_valid;
  wire [2:0] upk_wq_class;
  wire [ROW_W-1:0] upk_wq_data;
  wire upk_wq_pop;
  wire [CD_SLOTS_PER_BEAT-1:0] upk_b_valid;
  wire [CD_SLOTS_PER_BEAT*UPK_BQ_SLOT_W-1:0] upk_b_data;
  wire upk_prs_err;
  wire upk_prs_over;
  wire upk_prs_idle;

  cd_upk_prs u_prs (
      .lclk         (lclk),
      .lrst_n       (lrst_n),
      .prs_init     (trn_link_init),
      .prs_fec_on   (trn_fec_on),
      .prs_in_valid (rtx_upk_valid),
      .prs_in_data  (rtx_upk_data),
      .prs_in_beat  (rtx_upk_beat),
      .prs_limit    (crd_upk_limit),
      .prs_stg_data (upk_stg_data),
      .prs_stg_fill (upk_stg_fill),
      .prs_pend_zero(upk_pend_zero),
      .prs_wq_valid (upk_wq_valid),
      .prs_wq_class (upk_wq_class),
      .prs_wq_data  (upk_wq_data),
      .prs_wq_pop   (upk_wq_pop),
      .prs_b_valid  (upk_b_valid),
      .prs_b_data   (upk_b_data),
      .prs_lm_valid (upk_crd_lm_valid),
      .prs_lm_data  (upk_crd_lm_data),
      .prs_wlm_valid(upk_trn_wlm_valid),
      .prs_wlm_width(upk_trn_wlm_width),
      .prs_wlm_epoch(upk_trn_wlm_epoch),
      .prs_err      (upk_prs_err),
      .prs_over     (upk_prs_over),
      .prs_idle     (upk_prs_idle)
  );

  // Receive SRAM and class lists
  wire [CLASSES*OCC_W-1:0] upk_rdr_occ;
  wire [CLASSES*3-1:0] upk_rdr_need;
  wire [CLASSES-1:0] upk_rdr_free;
  wire [CLASSES*3-1:0] upk_in_cnt;
  wire [CLASSES*UPK_FILL_W-1:0] upk_in_skip;
  wire [CLASSES*ROW_W-1:0] upk_in_data;
  wire upk_buf_err;
  wire upk_buf_idle;

  cd_upk_buf u_buf (
      .lclk         (lclk),
      .lrst_n       (lrst_n),
      .buf_init     (trn_link_init),
      .buf_wq_valid (upk_wq_valid),
      .buf_wq_class (upk_wq_class),
      .buf_wq_data  (upk_wq_data),
      .buf_wq_pop   (upk_wq_pop),
      .buf_stg_data (upk_stg_data),
      .buf_stg_fill (upk_stg_fill),
      .buf_pend_zero(upk_pend_zero),
      .buf_rdr_occ  (upk_rdr_occ),
      .buf_rdr_need (upk_rdr_need),
      .buf_rdr_free (upk_rdr_free),
      .buf_in_cnt   (upk_in_cnt),
      .buf_in_skip  (upk_in_skip),
      .buf_in_data  (upk_in_data),
      .buf_row_free (upk_crd_row_free),
      .buf_err      (upk_buf_err),
      .buf_idle     (upk_buf_idle)
  );

  // Readers, one per class
  wire [CLASSES-1:0] upk_out_valid;
  wire [CLASSES*ROW_W-1:0] upk_out_data;
  wire [CLASSES*3-1:0] upk_out_cnt;
  wire [CLASSES*CD_SLOT_W-1:0] upk_out_hdr;
  wire [CLASSES-1:0] upk_out_first;
  wire [CLASSES-1:0] upk_out_last;
  wire [CLASSES-1:0] upk_out_ready;
  wire [CLASSES-1:0] upk_rdr_busy;

  genvar gc;
  generate
    for (gc = 0; gc < CLASSES; gc = gc + 1) begin : g_rdr
      cd_upk_rdr #(
          .SINGLE    ((gc == CD_CLASS_RD) ? 1 : 0),
          .HDR_BESIDE((gc == CD_CLASS_RSP || gc == CD_CLASS_RAW) ? 1 : 0)
      ) u_rdr (
          .lclk         (lclk),
          .lrst_n       (lrst_n),
          .rdr_init     (trn_link_init),
          .rdr_in_cnt   (upk_in_cnt[gc*3+:3]),
          .rdr_in_skip  (upk_in_skip[gc*UPK_FILL_W+:UPK_FILL_W]),
          .rdr_in_data  (upk_in_data[gc*ROW_W+:ROW_W]),
          .rdr_occ      (upk_rdr_occ[gc*OCC_W+:OCC_W]),
          .rdr_need     (upk_rdr_need[gc*3+:3]),
          .rdr_free     (upk_rdr_free[gc]),
          .rdr_busy     (upk_rdr_busy[gc]),
          .rdr_out_valid(upk_out_valid[gc]),
          .rdr_out_data (upk_out_data[gc*ROW_W+:ROW_W]),
          .rdr_out_cnt  (upk_out_cnt[gc*3+:3]),
          .rdr_out_hdr  (upk_out_hdr[gc*CD_SLOT_W+:CD_SLOT_W]),
          .rdr_out_first(upk_out_first[gc]),
          .rdr_out_last (upk_out_last[gc]),
          .rdr_out_ready(upk_out_ready[gc])
      );
    end
  endgenerate

  // Consumer ports
  assign upk_axm_rd_valid = upk_out_valid[CD_CLASS_RD];
  assign upk_axm_rd_data = upk_out_data[CD_CLASS_RD*ROW_W+:ROW_W];
  assign upk_axm_rd_cnt = upk_out_cnt[CD_CLASS_RD*3+:3];
  assign upk_axm_rd_first = upk_out_first[CD_CLASS_RD];
  assign upk_axm_rd_last = upk_out_last[CD_CLASS_RD];

  assign upk_axm_wr_valid = upk_out_valid[CD_CLASS_WR];
  assign upk_axm_wr_data = upk_out_data[CD_CLASS_WR*ROW_W+:ROW_W];
  assign upk_axm_wr_cnt = upk_out_cnt[CD_CLASS_WR*3+:3];
  assign upk_axm_wr_first = upk_out_first[CD_CLASS_WR];
  assign upk_axm_wr_last = upk_out_last[CD_CLASS_WR];

  assign upk_axs_rsp_valid = upk_out_valid[CD_CLASS_RSP];
  assign upk_axs_rsp_data = upk_out_data[CD_CLASS_RSP*ROW_W+:ROW_W];
  assign upk_axs_rsp_cnt = upk_out_cnt[CD_CLASS_RSP*3+:3];
  // The header register and the B queue RAM have no reset, so their fields
  // are forced to zero while the valid is low to leave reset known
  assign upk_axs_rsp_hdr = upk_out_hdr[CD_CLASS_RSP*CD_SLOT_W+:CD_SLOT_W] &
      {CD_SLOT_W{upk_out_valid[CD_CLASS_RSP]}};
  wire upk_hdr_unused = ^{
    upk_out_hdr[CLASSES*CD_SLOT_W-1:CD_CLASS_RSP*CD_SLOT_W+CD_SLOT_W],
    upk_out_hdr[CD_CLASS_RSP*CD_SLOT_W-1:0]
  };
  assign upk_axs_rsp_first = upk_out_first[CD_CLASS_RSP];
  assign upk_axs_rsp_last = upk_out_last[CD_CLASS_RSP];

  assign upk_stm_st_valid = upk_out_valid[CD_CLASS_ST];
  assign upk_stm_st_data = upk_out_data[CD_CLASS_ST*ROW_W+:ROW_W];
  assign upk_stm_st_cnt = upk_out_cnt[CD_CLASS_ST*3+:3];
  assign upk_stm_st_first = upk_out_first[CD_CLASS_ST];
  assign upk_stm_st_last = upk_out_last[CD_CLASS_ST];

  assign upk_stm_raw_valid = upk_out_valid[CD_CLASS_RAW];
  assign upk_stm_raw_data = upk_out_data[CD_CLASS_RAW*ROW_W+:ROW_W];
  assign upk_stm_raw_cnt = upk_out_cnt[CD_CLASS_RAW*3+:3];
  assign upk_stm_raw_first = upk_out_first[CD_CLASS_RAW];
  assign upk_stm_raw_last = upk_out_last[CD_CLASS_RAW];

  assign upk_out_ready = {
    stm_upk_raw_ready, stm_upk_st_ready, axs_upk_rsp_ready, axm_upk_wr_ready, axm_upk_rd_ready
  };

  // B queue
  wire upk_bq_err;
  wire upk_bq_idle;
  wire [7:0] upk_bq_id;
  wire [1:0] upk_bq_resp;
  wire [7:0] upk_bq_user;

  cd_upk_bq u_bq (
      .lclk        (lclk),
      .lrst_n      (lrst_n),
      .bq_init     (trn_link_init),
      .bq_in_valid (upk_b_valid),
      .bq_in_data  (upk_b_data),
      .bq_out_valid(upk_axs_b_valid),
      .bq_out_id   (upk_bq_id),
      .bq_out_resp (upk_bq_resp),
      .bq_out_user (upk_bq_user),
      .bq_out_ready(axs_upk_b_ready),
      .bq_err      (upk_bq_err),
      .bq_idle     (upk_bq_idle)
  );

  assign upk_axs_b_id   = upk_bq_id & {8{upk_axs_b_valid}};
  assign upk_axs_b_resp = upk_bq_resp & {2{upk_axs_b_valid}};
  assign upk_axs_b_user = upk_bq_user & {8{upk_axs_b_valid}};

  // Events and status. An arrival beyond a grant, a B beyond the queue or a
  // row with no room is fatal. We report the first one and ask cd_trn to take
  // the link down, and stay quiet until the link layer is initialised, because
  // beats already accepted keep arriving and would log it again.
  wire upk_fatal = upk_prs_over || upk_buf_err || upk_bq_err;
  reg  upk_fatal_q;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      upk_reg_rx_msg <= {CLASSES{1'b0}};
    end else begin
      upk_reg_rx_msg <= upk_out_valid & upk_out_ready & upk_out_last;
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      upk_reg_proto_err <= 1'b0;
      upk_trn_fatal_err <= 1'b0;
      upk_fatal_q       <= 1'b0;
    end else if (trn_link_init) begin
      upk_reg_proto_err <= 1'b0;
      upk_trn_fatal_err <= 1'b0;
      upk_fatal_q       <= 1'b0;
    end else begin
      upk_reg_proto_err <= !upk_fatal_q && (upk_prs_err || upk_fatal);
      upk_trn_fatal_err <= !upk_fatal_q && upk_fatal;
      upk_fatal_q       <= upk_fatal_q || upk_fatal;
    end
  end

  assign upk_pwr_idle = upk_prs_idle && upk_buf_idle && upk_bq_idle && !(|upk_rdr_busy) &&
      !upk_crd_lm_valid;

  // Messages already accepted by cd_rtx are delivered whatever the link state
  wire upk_unused = trn_link_up;

endmodule
