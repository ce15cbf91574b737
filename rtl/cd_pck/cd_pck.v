// Flit packer. Between messages we start the weighted round robin winner among
// the classes whose whole message fits in its credits, and put any waiting LM
// and B slot in front of its first beat in the same cycle. The rest of the
// message then streams in one beat a cycle from the same source. When the
// class keeps the grant, the first beat of its next message is taken beside
// the last beat of this one, so messages follow each other with no gap and
// cd_pck_flit packs the slots densely into flits. A width LM from cd_trn holds
// back every other slot until the packer is empty and then opens a flit of
// its own, which is flagged to cd_rtx.

module cd_pck (
    lclk,
    lrst_n,
    axs_pck_rd_valid,
    axs_pck_rd_data,
    axs_pck_rd_cnt,
    axs_pck_rd_last,
    axs_pck_rd_len,
    pck_axs_rd_ready,
    axs_pck_wr_valid,
    axs_pck_wr_data,
    axs_pck_wr_cnt,
    axs_pck_wr_last,
    axs_pck_wr_len,
    pck_axs_wr_ready,
    axs_pck_wr_next_valid,
    axs_pck_wr_next_data,
    axs_pck_wr_next_cnt,
    axs_pck_wr_next_last,
    axs_pck_wr_next_len,
    pck_axs_wr_next_ready,
    axm_pck_rsp_valid,
    axm_pck_rsp_data,
    axm_pck_rsp_cnt,
    axm_pck_rsp_last,
    axm_pck_rsp_len,
    pck_axm_rsp_ready,
    axm_pck_rsp_next_valid,
    axm_pck_rsp_next_data,
    axm_pck_rsp_next_cnt,
    axm_pck_rsp_next_last,
    axm_pck_rsp_next_len,
    pck_axm_rsp_next_ready,
    axm_pck_b_valid,
    axm_pck_b_data,
    pck_axm_b_ready,
    stm_pck_st_valid,
    stm_pck_st_data,
    stm_pck_st_cnt,
    stm_pck_st_last,
    stm_pck_st_len,
    pck_stm_st_ready,
    stm_pck_st_next_valid,
    stm_pck_st_next_data,
    stm_pck_st_next_cnt,
    stm_pck_st_next_last,
    stm_pck_st_next_len,
    pck_stm_st_next_ready,
    stm_pck_raw_valid,
    stm_pck_raw_data,
    stm_pck_raw_cnt,
    stm_pck_raw_last,
    stm_pck_raw_len,
    pck_stm_raw_ready,
    stm_pck_raw_next_valid,
    stm_pck_raw_next_data,
    stm_pck_raw_next_cnt,
    stm_pck_raw_next_last,
    stm_pck_raw_next_len,
    pck_stm_raw_next_ready,
    axs_pck_wr_busy,
    axm_pck_rsp_busy,
    stm_pck_st_busy,
    stm_pck_raw_busy,
    crd_pck_lm_valid,
    crd_pck_lm_data,
    pck_crd_lm_ready,
    trn_pck_wlm_valid,
    trn_pck_wlm_data,
    pck_trn_wlm_ready,
    crd_pck_avail,
    crd_pck_avail_next,
    pck_crd_use_valid,
    pck_crd_use_class,
    pck_crd_use_slots,
    pck_crd_starved,
    pck_crd_busy,
    pck_rtx_valid,
    pck_rtx_data,
    pck_rtx_beat,
    pck_rtx_wlm,
    pck_rtx_pending,
    rtx_pck_ready,
    trn_link_up,
    trn_link_init,
    trn_fec_on,
    cfg_wrr,
    pck_pwr_idle,
    pck_pwr_backlog,
    pck_reg_tx_msg
);

  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"

  localparam integer NC = CD_NUM_CLASSES;
  localparam integer WR_CNT_W = 4;
  localparam integer FILL_W = 6;
  localparam integer BACKLOG_W = 9;
  localparam integer PART_W = CD_MSG_LEN_W + 1;
  localparam [NC-1:0] RD_HOT = {{(NC - 1) {1'b0}}, 1'b1};

  // Largest message of each class, RD to RAW
  localparam [NC*CD_CRD_SLOT_W-1:0] LARGEST_SLOTS = CD_LARGEST_SLOTS;

  input wire lclk;
  input wire lrst_n;
  input wire axs_pck_rd_valid;
  input wire [CD_BEAT_W-1:0] axs_pck_rd_data;
  input wire [CD_SLOT_CNT_W-1:0] axs_pck_rd_cnt;
  input wire axs_pck_rd_last;
  input wire [CD_MSG_LEN_W-1:0] axs_pck_rd_len;
  output wire pck_axs_rd_ready;
  input wire axs_pck_wr_valid;
  input wire [CD_BEAT_W-1:0] axs_pck_wr_data;
  input wire [CD_SLOT_CNT_W-1:0] axs_pck_wr_cnt;
  input wire axs_pck_wr_last;
  input wire [CD_MSG_LEN_W-1:0] axs_pck_wr_len;
  output wire pck_axs_wr_ready;
  input wire axs_pck_wr_next_valid;
  input wire [CD_BEAT_W-1:0] axs_pck_wr_next_data;
  input wire [CD_SLOT_CNT_W-1:0] axs_pck_wr_next_cnt;
  input wire axs_pck_wr_next_last;
  input wire [CD_MSG_LEN_W-1:0] axs_pck_wr_next_len;
  output wire pck_axs_wr_next_ready;
  input wire axm_pck_rsp_valid;
  input wire [CD_BEAT_W-1:0] axm_pck_rsp_data;
  input wire [CD_SLOT_CNT_W-1:0] axm_pck_rsp_cnt;
  input wire axm_pck_rsp_last;
  input wire [CD_MSG_LEN_W-1:0] axm_pck_rsp_len;
  output wire pck_axm_rsp_ready;
  input wire axm_pck_rsp_next_valid;
  input wire [CD_BEAT_W-1:0] axm_pck_rsp_next_data;
  input wire [CD_SLOT_CNT_W-1:0] axm_pck_rsp_next_cnt;
  input wire axm_pck_rsp_next_last;
  input wire [CD_MSG_LEN_W-1:0] axm_pck_rsp_next_len;
  output wire pck_axm_rsp_next_ready;
  input wire axm_pck_b_valid;
  input wire [CD_SLOT_W-1:0] axm_pck_b_data;
  output wire pck_axm_b_ready;
  input wire stm_pck_st_valid;
  input wire [CD_BEAT_W-1:0] stm_pck_st_data;
  input wire [CD_SLOT_CNT_W-1:0] stm_pck_st_cnt;
  input wire stm_pck_st_last;
  input wire [CD_MSG_LEN_W-1:0] stm_pck_st_len;
  output wire pck_stm_st_ready;
  input wire stm_pck_st_next_valid;
  input wire [CD_BEAT_W-1:0] stm_pck_st_next_data;
  input wire [CD_SLOT_CNT_W-1:0] stm_pck_st_next_cnt;
  input wire stm_pck_st_next_last;
  input wire [CD_MSG_LEN_W-1:0] stm_pck_st_next_len;
  output wire pck_stm_st_next_ready;
  input wire stm_pck_raw_valid;
  input wire [CD_BEAT_W-1:0] stm_pck_raw_data;
  input wire [CD_SLOT_CNT_W-1:0] stm_pck_raw_cnt;
  input wire stm_pck_raw_last;
  input wire [CD_MSG_LEN_W-1:0] stm_pck_raw_len;
  output wire pck_stm_raw_ready;
  input wire stm_pck_raw_next_valid;
  input wire [CD_BEAT_W-1:0] stm_pck_raw_next_data;
  input wire [CD_SLOT_CNT_W-1:0] stm_pck_raw_next_cnt;
  input wire stm_pck_raw_next_last;
  input wire [CD_MSG_LEN_W-1:0] stm_pck_raw_next_len;
  output wire pck_stm_raw_next_ready;
  input wire axs_pck_wr_busy;
  input wire axm_pck_rsp_busy;
  input wire stm_pck_st_busy;
  input wire stm_pck_raw_busy;
  input wire crd_pck_lm_valid;
  input wire [CD_SLOT_W-1:0] crd_pck_lm_data;
  output wire pck_crd_lm_ready;
  input wire trn_pck_wlm_valid;
  input wire [CD_SLOT_W-1:0] trn_pck_wlm_data;
  output wire pck_trn_wlm_ready;
  input wire [NC*CD_CRD_SLOT_W-1:0] crd_pck_avail;
  input wire [NC*CD_CRD_SLOT_W-1:0] crd_pck_avail_next;
  output reg pck_crd_use_valid;
  output reg [CD_CLASS_W-1:0] pck_crd_use_class;
  output reg [CD_MSG_LEN_W-1:0] pck_crd_use_slots;
  output reg [NC-1:0] pck_crd_starved;
  output wire [NC-1:0] pck_crd_busy;
  output wire pck_rtx_valid;
  output wire [CD_BEAT_W-1:0] pck_rtx_data;
  output wire [CD_BEAT_IDX_W-1:0] pck_rtx_beat;
  output wire pck_rtx_wlm;
  input wire rtx_pck_ready;
  input wire trn_link_up;
  input wire trn_fec_on;
  input wire trn_link_init;
  input wire [NC*4-1:0] cfg_wrr;
  output wire pck_rtx_pending;
  output reg pck_pwr_idle;
  output reg [BACKLOG_W-1:0] pck_pwr_backlog;
  output reg [NC-1:0] pck_reg_tx_msg;

  // Sources in class order
  wire    [              NC-1:0] pck_src_valid;
  wire    [              NC-1:0] pck_src_last;
  wire    [    NC*CD_BEAT_W-1:0] pck_src_data;
  wire    [NC*CD_SLOT_CNT_W-1:0] pck_src_cnt;
  wire    [ NC*CD_MSG_LEN_W-1:0] pck_src_len;

  // Sources that hold part of a message, or a whole one, not yet offered
  wire    [              NC-1:0] pck_src_busy;

  // First beat of the next message behind a last beat, RD has none
  wire    [              NC-1:0] pck_next_valid;
  wire    [              NC-1:0] pck_next_last;
  wire    [    NC*CD_BEAT_W-1:0] pck_next_data;
  wire    [NC*CD_SLOT_CNT_W-1:0] pck_next_cnt;
  wire    [ NC*CD_MSG_LEN_W-1:0] pck_next_len;

  // Message in progress
  reg                            pck_cur_active_s1;
  reg     [      CD_CLASS_W-1:0] pck_cur_class_s1;

  reg     [              NC-1:0] pck_fits_s1;
  reg     [              NC-1:0] pck_fits_now_s1;
  reg     [              NC-1:0] pck_room_q;
  reg     [              NC-1:0] pck_len_fit_q;
  reg     [              NC-1:0] pck_room_next;
  reg     [              NC-1:0] pck_len_fit_next;
  reg     [   CD_CRD_SLOT_W-1:0] pck_len_ext;
  reg     [   CD_CRD_SLOT_W-1:0] pck_use_ext;
  reg     [   CD_CRD_SLOT_W-1:0] pck_avail_next_cls;
  reg     [   CD_CRD_SLOT_W-1:0] pck_largest_cls;
  reg     [              NC-1:0] pck_elig_s1;
  reg     [              NC-1:0] pck_other_s1;
  reg     [              NC-1:0] pck_cur_onehot_s1;
  reg     [              NC-1:0] pck_ready_s1;
  reg     [              NC-1:0] pck_next_ready_s1;
  reg     [              NC-1:0] pck_charge_s1;
  reg     [              NC-1:0] pck_charge_q;
  reg     [              NC-1:0] pck_stream_q;
  wire    [              NC-1:0] pck_under_way_s1;
  wire    [              NC-1:0] pck_short_s1;
  wire                           pck_close_hold_s1;
  reg     [   CD_CRD_SLOT_W-1:0] pck_pend_ext;
  reg     [   CD_CRD_SLOT_W-1:0] pck_pend_now_ext;
  reg     [   CD_CRD_SLOT_W-1:0] pck_avail_cls;
  reg     [              NC-1:0] pck_beat_sel_s1;
  reg     [       CD_BEAT_W-1:0] pck_beat_data_s1;
  reg     [       CD_BEAT_W-1:0] pck_join_data_s1;
  reg     [   CD_SLOT_CNT_W-1:0] pck_beat_cnt_s1;
  reg     [       CD_BEAT_W-1:0] pck_beat_mask_s1;
  reg     [                 1:0] pck_lead_s1;
  reg     [   CD_SLOT_CNT_W-1:0] pck_hdr_cnt_s1;
  reg     [    CD_MSG_LEN_W-1:0] pck_hdr_len_s1;
  reg                            pck_hdr_last_s1;
  reg     [     2*CD_BEAT_W-1:0] pck_wr_slots_s1;
  reg     [        WR_CNT_W-1:0] pck_wr_cnt_s1;
  reg     [       CD_SLOT_W-1:0] pck_pre_slot0_s1;
  reg     [       CD_SLOT_W-1:0] pck_pre_slot1_s1;
  reg     [        WR_CNT_W-1:0] pck_pre_cnt_s1;
  reg     [     2*CD_SLOT_W-1:0] pck_pre_slots_s1;
  reg     [      CD_CLASS_W-1:0] pck_avail_class;
  integer                        cls;

  wire                           pck_flush;
  wire                           pck_space_ok;
  wire                           pck_in_ok_s1;
  wire                           pck_bound_ok_s1;
  wire                           pck_hdr_take_s1;
  wire                           pck_cont_take_s1;
  wire                           pck_merge_s1;
  wire                           pck_use_valid_s1;
  wire    [      CD_CLASS_W-1:0] pck_use_class_s1;
  wire    [    CD_MSG_LEN_W-1:0] pck_use_slots_s1;
  wire                           pck_keep_ok_s1;
  wire                           pck_wrr_left_ok;
  wire                           pck_lm_take_s1;
  wire                           pck_b_take_s1;
  wire                           pck_close_ok_s1;
  wire                           pck_bypass_ok_s1;
  wire    [              NC-1:0] pck_grant_s1;
  wire    [      CD_CLASS_W-1:0] pck_grant_class_s1;
  wire    [   CD_SLOT_CNT_W-1:0] pck_cont_cnt_s1;
  wire                           pck_cont_last_s1;
  wire    [   CD_SLOT_CNT_W-1:0] pck_join_cnt_s1;
  wire                           pck_join_last_s1;
  wire    [    CD_MSG_LEN_W-1:0] pck_join_len_s1;
  wire                           pck_flit_idle;
  wire    [          FILL_W-1:0] pck_buf_fill;
  wire                           pck_wlm_hold_s1;
  wire                           pck_wlm_take_s1;
  reg                            pck_wlm_mark;
  reg     [       BACKLOG_W-1:0] pck_backlog_next;
  reg     [       NC*PART_W-1:0] pck_backlog_cls_next;
  reg     [       NC*PART_W-1:0] pck_backlog_cls_q;
  reg     [          FILL_W-1:0] pck_backlog_fill_q;
  reg     [         BACKLOG_W:0] pck_backlog_sum;

  // A started message, a buffered slot, a header that fits or a stream
  // between two messages will reach cd_rtx as a data flit
  assign pck_rtx_pending = pck_cur_active_s1 || !pck_flit_idle ||
      ((pck_src_valid & pck_fits_s1) != {NC{1'b0}}) || (pck_under_way_s1 != {NC{1'b0}});

  assign pck_src_valid = {
    stm_pck_raw_valid, stm_pck_st_valid, axm_pck_rsp_valid, axs_pck_wr_valid, axs_pck_rd_valid
  };
  assign pck_src_last = {
    stm_pck_raw_last, stm_pck_st_last, axm_pck_rsp_last, axs_pck_wr_last, axs_pck_rd_last
  };
  assign pck_src_data = {
    stm_pck_raw_data, stm_pck_st_data, axm_pck_rsp_data, axs_pck_wr_data, axs_pck_rd_data
  };
  assign pck_src_cnt = {
    stm_pck_raw_cnt, stm_pck_st_cnt, axm_pck_rsp_cnt, axs_pck_wr_cnt, axs_pck_rd_cnt
  };
  assign pck_src_len = {
    stm_pck_raw_len, stm_pck_st_len, axm_pck_rsp_len, axs_pck_wr_len, axs_pck_rd_len
  };

  assign pck_src_busy = {stm_pck_raw_busy, stm_pck_st_busy, axm_pck_rsp_busy, axs_pck_wr_busy, 1'b0};

  assign pck_next_valid = {
    stm_pck_raw_next_valid, stm_pck_st_next_valid, axm_pck_rsp_next_valid, axs_pck_wr_next_valid, 1'b0
  };
  assign pck_next_last = {
    stm_pck_raw_next_last, stm_pck_st_next_last, axm_pck_rsp_next_last, axs_pck_wr_next_last, 1'b0
  };
  assign pck_next_data = {
    stm_pck_raw_next_data,
    stm_pck_st_next_data,
    axm_pck_rsp_next_data,
    axs_pck_wr_next_data,
    {CD_BEAT_W{1'b0}}
  };
  assign pck_next_cnt = {
    stm_pck_raw_next_cnt,
    stm_pck_st_next_cnt,
    axm_pck_rsp_next_cnt,
    axs_pck_wr_next_cnt,
    {CD_SLOT_CNT_W{1'b0}}
  };
  assign pck_next_len = {
    stm_pck_raw_next_len,
    stm_pck_st_next_len,
    axm_pck_rsp_next_len,
    axs_pck_wr_next_len,
    {CD_MSG_LEN_W{1'b0}}
  };

  assign pck_flush = trn_link_init;

  // Credit check and class selection. The fit of each class was worked out
  // in the cycle before, so no compare sits in front of the round robin.
  always @(*) begin
    for (cls = 0; cls < NC; cls = cls + 1) begin
      pck_pend_now_ext = pck_charge_q[cls] ?
          {{(CD_CRD_SLOT_W - CD_MSG_LEN_W) {1'b0}}, pck_crd_use_slots} : {CD_CRD_SLOT_W{1'b0}};
      pck_avail_cls = crd_pck_avail[cls*CD_CRD_SLOT_W+:CD_CRD_SLOT_W];
      pck_fits_now_s1[cls] = ({1'b0, {(CD_CRD_SLOT_W - CD_MSG_LEN_W) {1'b0}},
                               pck_src_len[cls*CD_MSG_LEN_W+:CD_MSG_LEN_W]} +
                              {1'b0, pck_pend_now_ext} <= {1'b0, pck_avail_cls});
      pck_avail_class = cls[CD_CLASS_W-1:0];
      pck_cur_onehot_s1[cls] = pck_cur_active_s1 && (pck_cur_class_s1 == pck_avail_class);
    end
    pck_fits_s1  = pck_room_q | pck_len_fit_q;
    pck_elig_s1  = pck_src_valid & pck_fits_s1 & {NC{!pck_cur_active_s1}};
    pck_other_s1 = pck_src_valid & ~pck_cur_onehot_s1;
  end

  // Fit for the next cycle, against cd_crd's next credits before the charge
  // it sees in this cycle, which is the one registered in the cycle before.
  // That charge and this cycle's new one are both taken off. A class has room
  // when any message of its own fits, which covers a header that shows up
  // next cycle. A header that waits keeps its own fit, because cd_crd
  // releases no rows of a class whose source is busy or whose charge is on
  // its way.
  always @(*) begin
    for (cls = 0; cls < NC; cls = cls + 1) begin
      pck_pend_ext = pck_charge_q[cls] ?
          {{(CD_CRD_SLOT_W - CD_MSG_LEN_W) {1'b0}}, pck_crd_use_slots} : {CD_CRD_SLOT_W{1'b0}};
      pck_use_ext = pck_charge_s1[cls] ?
          {{(CD_CRD_SLOT_W - CD_MSG_LEN_W) {1'b0}}, pck_use_slots_s1} : {CD_CRD_SLOT_W{1'b0}};
      pck_len_ext = {
        {(CD_CRD_SLOT_W - CD_MSG_LEN_W) {1'b0}}, pck_src_len[cls*CD_MSG_LEN_W+:CD_MSG_LEN_W]
      };
      pck_avail_next_cls = crd_pck_avail_next[cls*CD_CRD_SLOT_W+:CD_CRD_SLOT_W];
      pck_largest_cls = LARGEST_SLOTS[cls*CD_CRD_SLOT_W+:CD_CRD_SLOT_W];
      pck_room_next[cls] = ({2'b0, pck_avail_next_cls} >=
                            {2'b0, pck_largest_cls} + {2'b0, pck_pend_ext} + {2'b0, pck_use_ext});
      pck_len_fit_next[cls] = trn_link_up && pck_src_valid[cls] && !pck_ready_s1[cls] &&
          ({1'b0, pck_len_ext} + {1'b0, pck_pend_ext} <= {1'b0, pck_avail_next_cls});
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pck_room_q    <= {NC{1'b0}};
      pck_len_fit_q <= {NC{1'b0}};
    end else if (pck_flush) begin
      pck_room_q    <= {NC{1'b0}};
      pck_len_fit_q <= {NC{1'b0}};
    end else begin
      pck_room_q    <= pck_room_next;
      pck_len_fit_q <= pck_len_fit_next;
    end
  end

  // A class between two messages of a stream still counts as busy, so cd_crd
  // keeps its lent rows
  assign pck_crd_busy = pck_src_valid | pck_src_busy | pck_charge_q;

  assign pck_in_ok_s1 = trn_link_up && !pck_flush && pck_space_ok;
  // A waiting width LM stops every other take at the next message boundary,
  // and it is written only into an empty packer, so it is slot 0 of the next flit
  assign pck_wlm_hold_s1 = trn_pck_wlm_valid && !pck_cur_active_s1;
  assign pck_wlm_take_s1 = pck_in_ok_s1 && pck_wlm_hold_s1 && pck_flit_idle && !pck_wlm_mark;
  assign pck_bound_ok_s1 = pck_in_ok_s1 && !pck_cur_active_s1 && !pck_wlm_hold_s1;
  assign pck_hdr_take_s1 = pck_bound_ok_s1 && (pck_elig_s1 != {NC{1'b0}});
  assign pck_lm_take_s1 = pck_bound_ok_s1 && crd_pck_lm_valid;
  assign pck_b_take_s1 = pck_bound_ok_s1 && axm_pck_b_valid;
  assign pck_trn_wlm_ready = pck_wlm_take_s1;

  cd_pck_wrr u_wrr (
      .lclk         (lclk),
      .lrst_n       (lrst_n),
      .pck_wrr_flush(pck_flush),
      .cfg_wrr      (cfg_wrr),
      .pck_wrr_req  (pck_elig_s1),
      .pck_wrr_take (pck_hdr_take_s1),
      .pck_wrr_keep (pck_merge_s1),
      .pck_wrr_grant(pck_grant_s1),
      .pck_wrr_class(pck_grant_class_s1),
      .pck_wrr_left (pck_wrr_left_ok)
  );

  // First beat of the winner
  always @(*) begin
    pck_hdr_cnt_s1  = {CD_SLOT_CNT_W{1'b0}};
    pck_hdr_len_s1  = {CD_MSG_LEN_W{1'b0}};
    pck_hdr_last_s1 = 1'b0;
    for (cls = 0; cls < NC; cls = cls + 1) begin
      if (pck_grant_s1[cls]) begin
        pck_hdr_cnt_s1  = pck_src_cnt[cls*CD_SLOT_CNT_W+:CD_SLOT_CNT_W];
        pck_hdr_len_s1  = pck_src_len[cls*CD_MSG_LEN_W+:CD_MSG_LEN_W];
        pck_hdr_last_s1 = pck_src_last[cls];
      end
    end
  end

  // Beat data of the class that is taken, the winner between messages and
  // the current class inside one, and the first beat of the current class's
  // next message. Both are one-hot selects, so one wide mux serves headers
  // and continuations, and the join beat is zero between messages.
  always @(*) begin
    pck_beat_sel_s1 = pck_cur_onehot_s1 | (pck_grant_s1 & {NC{!pck_cur_active_s1}});
    pck_beat_data_s1 = {CD_BEAT_W{1'b0}};
    pck_join_data_s1 = {CD_BEAT_W{1'b0}};
    for (cls = 0; cls < NC; cls = cls + 1) begin
      pck_beat_data_s1 = pck_beat_data_s1 |
          ({CD_BEAT_W{pck_beat_sel_s1[cls]}} & pck_src_data[cls*CD_BEAT_W+:CD_BEAT_W]);
      pck_join_data_s1 = pck_join_data_s1 |
          ({CD_BEAT_W{pck_cur_onehot_s1[cls]}} & pck_next_data[cls*CD_BEAT_W+:CD_BEAT_W]);
    end
  end

  // Continuation beat of the message in progress, and the first beat of the
  // same class's next message behind it
  assign pck_cont_cnt_s1 = pck_src_cnt[pck_cur_class_s1*CD_SLOT_CNT_W+:CD_SLOT_CNT_W];
  assign pck_cont_last_s1 = pck_src_last[pck_cur_class_s1];
  assign pck_cont_take_s1 = pck_in_ok_s1 && pck_cur_active_s1 && pck_src_valid[pck_cur_class_s1];
  assign pck_join_cnt_s1 = pck_next_cnt[pck_cur_class_s1*CD_SLOT_CNT_W+:CD_SLOT_CNT_W];
  assign pck_join_last_s1 = pck_next_last[pck_cur_class_s1];
  assign pck_join_len_s1 = pck_next_len[pck_cur_class_s1*CD_MSG_LEN_W+:CD_MSG_LEN_W];

  // The next message joins the last beat when its class would win the round
  // robin at the boundary anyway: it still has weight left, or no other
  // source offers a header. Room (not the length fit) covers its length. A
  // waiting LM, B slot or width LM takes the boundary cycle instead.
  // Once the weight is spent every other header counts, eligible or not. A
  // header offered for the first time has no length fit yet, and letting the
  // join through would reload the owner's weight ahead of it.
  assign pck_keep_ok_s1 = pck_wrr_left_ok || (pck_other_s1 == {NC{1'b0}});
  assign pck_merge_s1 = pck_cont_take_s1 && pck_cont_last_s1 &&
      pck_next_valid[pck_cur_class_s1] && pck_room_q[pck_cur_class_s1] && pck_keep_ok_s1 &&
      !crd_pck_lm_valid && !axm_pck_b_valid && !trn_pck_wlm_valid;

  // Slots appended this cycle: LM, B and a first beat, a continuation beat
  // and the joining first beat, or a width LM alone. The lead slots (LM, B or
  // width LM) come only between messages, and the join beat only inside one.
  always @(*) begin
    pck_pre_slot0_s1 = pck_wlm_hold_s1 ? trn_pck_wlm_data :
        pck_lm_take_s1 ? crd_pck_lm_data : axm_pck_b_data;
    pck_pre_slot1_s1 = axm_pck_b_data;
    pck_pre_cnt_s1   = {{(WR_CNT_W - 1) {1'b0}}, pck_lm_take_s1} +
        {{(WR_CNT_W - 1) {1'b0}}, pck_b_take_s1};
    pck_lead_s1      = pck_pre_cnt_s1[1:0] | {1'b0, pck_wlm_hold_s1};
    pck_pre_slots_s1 = {pck_pre_slot1_s1, pck_pre_slot0_s1};
    if (pck_lead_s1 != 2'd2) begin
      pck_pre_slots_s1[CD_SLOT_W+:CD_SLOT_W] = {CD_SLOT_W{1'b0}};
    end
    if (pck_lead_s1 == 2'd0) begin
      pck_pre_slots_s1[0+:CD_SLOT_W] = {CD_SLOT_W{1'b0}};
    end
    pck_beat_cnt_s1 = pck_cur_active_s1 ? pck_cont_cnt_s1 : pck_hdr_cnt_s1;
    case (pck_beat_cnt_s1)
      3'd1: pck_beat_mask_s1 = {{(3 * CD_SLOT_W) {1'b0}}, {CD_SLOT_W{1'b1}}};
      3'd2: pck_beat_mask_s1 = {{(2 * CD_SLOT_W) {1'b0}}, {(2 * CD_SLOT_W) {1'b1}}};
      3'd3: pck_beat_mask_s1 = {{CD_SLOT_W{1'b0}}, {(3 * CD_SLOT_W) {1'b1}}};
      default: pck_beat_mask_s1 = {CD_BEAT_W{1'b1}};
    endcase
    pck_wr_slots_s1 = ({{CD_BEAT_W{1'b0}}, pck_beat_data_s1 & pck_beat_mask_s1} <<
                       {pck_lead_s1, 7'd0}) |
        ({{CD_BEAT_W{1'b0}}, pck_join_data_s1} << {pck_beat_cnt_s1, 7'd0}) |
        {{(2 * CD_BEAT_W - 2 * CD_SLOT_W) {1'b0}}, pck_pre_slots_s1};
    if (pck_cur_active_s1) begin
      if (!pck_cont_take_s1) begin
        pck_wr_cnt_s1 = {WR_CNT_W{1'b0}};
      end else if (pck_merge_s1) begin
        pck_wr_cnt_s1 = {1'b0, pck_cont_cnt_s1} + {1'b0, pck_join_cnt_s1};
      end else begin
        pck_wr_cnt_s1 = {1'b0, pck_cont_cnt_s1};
      end
    end else if (pck_wlm_hold_s1) begin
      pck_wr_cnt_s1 = {{(WR_CNT_W - 1) {1'b0}}, pck_wlm_take_s1};
    end else begin
      pck_wr_cnt_s1 = pck_pre_cnt_s1 +
          (pck_hdr_take_s1 ? {1'b0, pck_hdr_cnt_s1} : {WR_CNT_W{1'b0}});
    end
  end

  // Source handshakes
  always @(*) begin
    pck_ready_s1 = (pck_grant_s1 & {NC{pck_hdr_take_s1}}) |
        (pck_cur_onehot_s1 & {NC{pck_in_ok_s1}});
    pck_next_ready_s1 = pck_cur_onehot_s1 & {NC{pck_merge_s1}};
    pck_charge_s1 = pck_cur_active_s1 ? pck_next_ready_s1 : (pck_grant_s1 & {NC{pck_hdr_take_s1}});
  end

  assign pck_axs_rd_ready = pck_ready_s1[CD_CLASS_RD];
  assign pck_axs_wr_ready = pck_ready_s1[CD_CLASS_WR];
  assign pck_axm_rsp_ready = pck_ready_s1[CD_CLASS_RSP];
  assign pck_stm_st_ready = pck_ready_s1[CD_CLASS_ST];
  assign pck_stm_raw_ready = pck_ready_s1[CD_CLASS_RAW];
  assign pck_axs_wr_next_ready = pck_next_ready_s1[CD_CLASS_WR];
  assign pck_axm_rsp_next_ready = pck_next_ready_s1[CD_CLASS_RSP];
  assign pck_stm_st_next_ready = pck_next_ready_s1[CD_CLASS_ST];
  assign pck_stm_raw_next_ready = pck_next_ready_s1[CD_CLASS_RAW];
  assign pck_axm_b_ready = pck_bound_ok_s1;
  assign pck_crd_lm_ready = pck_bound_ok_s1;

  // Credit charge, registered in the cycle a message is committed. The
  // charge leaves cd_pck a cycle later to keep the round robin off the output.
  assign pck_use_valid_s1 = pck_hdr_take_s1 || pck_merge_s1;
  assign pck_use_class_s1 = pck_cur_active_s1 ? pck_cur_class_s1 : pck_grant_class_s1;
  assign pck_use_slots_s1 = pck_cur_active_s1 ? pck_join_len_s1 : pck_hdr_len_s1;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pck_crd_use_valid <= 1'b0;
      pck_crd_use_class <= {CD_CLASS_W{1'b0}};
      pck_crd_use_slots <= {CD_MSG_LEN_W{1'b0}};
      pck_charge_q      <= {NC{1'b0}};
    end else if (pck_flush) begin
      pck_crd_use_valid <= 1'b0;
      pck_crd_use_slots <= {CD_MSG_LEN_W{1'b0}};
      pck_charge_q      <= {NC{1'b0}};
    end else begin
      pck_crd_use_valid <= pck_use_valid_s1;
      pck_crd_use_class <= pck_use_class_s1;
      pck_crd_use_slots <= pck_use_valid_s1 ? pck_use_slots_s1 : {CD_MSG_LEN_W{1'b0}};
      pck_charge_q      <= pck_charge_s1;
    end
  end

  // A flit may close early only at a message boundary with nothing to take
  // but ARs. A steady stream of one-slot ARs would otherwise wait for a gap
  // or a full flit, and the far side's R data would come back bunched.
  assign pck_close_ok_s1 = !pck_cur_active_s1 && ((((pck_elig_s1 & ~RD_HOT) == {NC{1'b0}}) &&
      !crd_pck_lm_valid && !axm_pck_b_valid) || pck_wlm_hold_s1);

  // Stream between two messages: a class that had a beat taken and whose
  // source has stayed busy since. A class that is only staging its first
  // message does not count, so a lone AR never waits behind it.
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pck_stream_q <= {NC{1'b0}};
    end else if (pck_flush) begin
      pck_stream_q <= {NC{1'b0}};
    end else begin
      pck_stream_q <= (pck_stream_q | (pck_ready_s1 & pck_src_valid)) & pck_src_busy;
    end
  end

  // While such a class has room, a short flit waits a few cycles for its next
  // message (cd_pck_flit bounds the wait)
  assign pck_under_way_s1 = pck_stream_q & pck_src_busy & pck_room_q & ~pck_src_valid;
  assign pck_close_hold_s1 = !pck_wlm_hold_s1 && (pck_under_way_s1 != {NC{1'b0}});

  // The slots of this cycle may leave as a flit of their own when they end a
  // message and no other class waits to join them. With at most one class
  // eligible the winner is known without the round robin, which keeps this
  // off the grant's fanout.
  assign pck_bypass_ok_s1 = !pck_cur_active_s1 && !pck_wlm_hold_s1 && !pck_close_hold_s1 &&
      ((pck_elig_s1 & (pck_elig_s1 - 1'b1)) == {NC{1'b0}}) &&
      ((pck_elig_s1 & ~pck_src_last) == {NC{1'b0}});

  // Width LM flag, raised with beat 0 of the flit that opens with the LM
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pck_wlm_mark <= 1'b0;
    end else if (pck_flush) begin
      pck_wlm_mark <= 1'b0;
    end else if (pck_wlm_take_s1) begin
      pck_wlm_mark <= 1'b1;
    end else if (pck_rtx_valid && rtx_pck_ready && (pck_rtx_beat == {CD_BEAT_IDX_W{1'b0}})) begin
      pck_wlm_mark <= 1'b0;
    end
  end

  assign pck_rtx_wlm = pck_wlm_mark && pck_rtx_valid && (pck_rtx_beat == {CD_BEAT_IDX_W{1'b0}});

  // Backlog for the width policy: whole messages offered at the inputs plus
  // the slots already buffered. A busy class can stay the current one from
  // message to message, because the next message's first beat is taken beside
  // a last beat, so that next message counts as soon as it is offered.
  // Each class's part and the fill are registered first and summed in the
  // next cycle. Ten operands in one cycle behind the input ports missed
  // 480 MHz.
  always @(*) begin
    for (cls = 0; cls < NC; cls = cls + 1) begin
      pck_backlog_cls_next[cls*PART_W+:PART_W] =
          ((pck_src_valid[cls] && !pck_cur_onehot_s1[cls]) ?
           {1'b0, pck_src_len[cls*CD_MSG_LEN_W+:CD_MSG_LEN_W]} : {PART_W{1'b0}}) +
          (pck_next_valid[cls] ?
           {1'b0, pck_next_len[cls*CD_MSG_LEN_W+:CD_MSG_LEN_W]} : {PART_W{1'b0}});
    end
    pck_backlog_sum = {{(BACKLOG_W + 1 - FILL_W) {1'b0}}, pck_backlog_fill_q};
    for (cls = 0; cls < NC; cls = cls + 1) begin
      pck_backlog_sum = pck_backlog_sum +
          {{(BACKLOG_W + 1 - PART_W) {1'b0}}, pck_backlog_cls_q[cls*PART_W+:PART_W]};
    end
    pck_backlog_next = pck_backlog_sum[BACKLOG_W] ? {BACKLOG_W{1'b1}} :
        pck_backlog_sum[BACKLOG_W-1:0];
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pck_backlog_cls_q  <= {(NC * PART_W) {1'b0}};
      pck_backlog_fill_q <= {FILL_W{1'b0}};
    end else begin
      pck_backlog_cls_q  <= pck_backlog_cls_next;
      pck_backlog_fill_q <= pck_buf_fill;
    end
  end

  // A busy class between messages that has lost its room for a largest
  // message is flagged starved at once rather than when a header no longer
  // fits. The loan takes a whole credit loop, and asking early lets it arrive
  // while the class still sends on what it has.
  assign pck_short_s1 = pck_src_busy & ~pck_room_q;

  // Message in progress
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pck_cur_active_s1 <= 1'b0;
      pck_cur_class_s1  <= {CD_CLASS_W{1'b0}};
    end else if (pck_flush) begin
      pck_cur_active_s1 <= 1'b0;
      pck_cur_class_s1  <= {CD_CLASS_W{1'b0}};
    end else if (pck_hdr_take_s1 && !pck_hdr_last_s1) begin
      pck_cur_active_s1 <= 1'b1;
      pck_cur_class_s1  <= pck_grant_class_s1;
    end else if (pck_merge_s1) begin
      pck_cur_active_s1 <= !pck_join_last_s1;
    end else if (pck_cont_take_s1 && pck_cont_last_s1) begin
      pck_cur_active_s1 <= 1'b0;
    end
  end

  // Status
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pck_crd_starved <= {NC{1'b0}};
      pck_reg_tx_msg  <= {NC{1'b0}};
      pck_pwr_idle    <= 1'b1;
      pck_pwr_backlog <= {BACKLOG_W{1'b0}};
    end else begin
      pck_pwr_backlog <= pck_backlog_next;
      pck_crd_starved <= ((pck_src_valid & ~pck_fits_now_s1) | pck_short_s1) & ~pck_cur_onehot_s1 &
          {NC{trn_link_up}};
      pck_reg_tx_msg  <= pck_charge_s1;
      pck_pwr_idle    <= pck_flit_idle && !pck_cur_active_s1 && (pck_wr_cnt_s1 == {WR_CNT_W{1'b0}});
    end
  end

  cd_pck_flit u_flit (
      .lclk            (lclk),
      .lrst_n          (lrst_n),
      .pck_flit_flush  (pck_flush),
      .trn_link_up     (trn_link_up),
      .trn_fec_on      (trn_fec_on),
      .pck_wr_cnt_s1   (pck_wr_cnt_s1),
      .pck_wr_slots_s1 (pck_wr_slots_s1),
      .pck_close_ok_s1 (pck_close_ok_s1),
      .pck_close_hold_s1(pck_close_hold_s1),
      .pck_bypass_ok_s1(pck_bypass_ok_s1),
      .pck_space_ok    (pck_space_ok),
      .pck_rtx_valid   (pck_rtx_valid),
      .pck_rtx_data    (pck_rtx_data),
      .pck_rtx_beat    (pck_rtx_beat),
      .rtx_pck_ready   (rtx_pck_ready),
      .pck_flit_idle   (pck_flit_idle),
      .pck_buf_fill    (pck_buf_fill)
  );

endmodule
