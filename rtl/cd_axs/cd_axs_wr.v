// Write half of the AXI subordinate. Accepted AWs take a tag in the write
// table and queue for the staging builder. Write bursts are counted at the
// W port, so in error mode a write may complete with SLVERR as soon as its
// WLAST has been accepted, whether its AW came first or not. AWs still
// waiting for their WLAST queue in AW order, and each WLAST marks the oldest.

module cd_axs_wr (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         axs_err_mode,
    input  wire         axs_recover,
    input  wire         pwr_port_block,
    input  wire [  7:0] s_axi_awid,
    input  wire [ 47:0] s_axi_awaddr,
    input  wire [  7:0] s_axi_awlen,
    input  wire [  2:0] s_axi_awsize,
    input  wire [  1:0] s_axi_awburst,
    input  wire         s_axi_awlock,
    input  wire [  3:0] s_axi_awcache,
    input  wire [  2:0] s_axi_awprot,
    input  wire [  3:0] s_axi_awqos,
    input  wire [  3:0] s_axi_awregion,
    input  wire [  7:0] s_axi_awuser,
    input  wire         s_axi_awvalid,
    output wire         s_axi_awready,
    input  wire [511:0] s_axi_wdata,
    input  wire [ 63:0] s_axi_wstrb,
    input  wire         s_axi_wlast,
    input  wire [  7:0] s_axi_wuser,
    input  wire         s_axi_wvalid,
    output wire         s_axi_wready,
    output wire [  7:0] s_axi_bid,
    output wire [  1:0] s_axi_bresp,
    output wire [  7:0] s_axi_buser,
    output wire         s_axi_bvalid,
    input  wire         s_axi_bready,
    output wire         axs_pck_wr_valid,
    output wire [511:0] axs_pck_wr_data,
    output wire [  2:0] axs_pck_wr_cnt,
    output wire         axs_pck_wr_last,
    output wire [  6:0] axs_pck_wr_len,
    input  wire         pck_axs_wr_ready,
    output wire         axs_pck_wr_next_valid,
    output wire [511:0] axs_pck_wr_next_data,
    output wire [  2:0] axs_pck_wr_next_cnt,
    output wire         axs_pck_wr_next_last,
    output wire [  6:0] axs_pck_wr_next_len,
    input  wire         pck_axs_wr_next_ready,
    output wire         axs_pck_wr_busy,
    input  wire         upk_axs_b_valid,
    input  wire [  7:0] upk_axs_b_id,
    input  wire [  1:0] upk_axs_b_resp,
    input  wire [  7:0] upk_axs_b_user,
    output wire         axs_upk_b_ready,
    output wire         axs_wr_busy,
    output wire         axs_wr_settled,
    output wire         axs_wr_slverr
);

  `include "cd_msg_defs.vh"

  localparam integer TAG_W = 6;
  localparam integer CNT_W = 9;
  localparam integer ROOM_W = 7;
  localparam integer BBEAT_W = 8 + 2 + 8;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [CNT_W-1:0] AHEAD_MAX = 9'd128;

  localparam [1:0] DRN_IDLE = 2'd0;
  localparam [1:0] DRN_PICK = 2'd1;
  localparam [1:0] DRN_EMIT = 2'd2;
  localparam [1:0] DRN_WAIT = 2'd3;

  wire    [           1:0] bq_count_unused;
  // Write table and burst accounting
  wire    [           7:0] wr_id_rd;
  reg     [     CNT_W-1:0] wr_aw_count;
  reg     [     CNT_W-1:0] wr_wlast_count;
  reg                      wr_w_mid;
  wire    [     CNT_W-1:0] wr_balance;
  wire                     wr_need_data;
  wire                     wr_need_aw;
  wire                     wr_ahead_full;
  wire    [CD_WR_TAGS-1:0] wr_done;
  reg     [CD_WR_TAGS-1:0] wr_has_data;
  wire                     wr_wlast_take;
  wire                     wr_data_first;
  wire                     pend_push;
  wire                     pend_pop;
  wire                     pend_ready;
  wire                     pend_valid;
  wire    [     TAG_W-1:0] pend_tag;
  wire    [           6:0] pend_count_unused;
  integer                  pick_index;

  wire                     wr_alloc_ok;
  wire    [     TAG_W-1:0] wr_alloc_tag;
  wire                     wr_push;
  wire                     wr_pop;
  wire    [           7:0] wr_pop_id;
  wire    [     TAG_W-1:0] wr_look_tag;
  wire                     wr_settled;
  wire    [CD_WR_TAGS-1:0] wr_tag_busy;
  wire                     wr_any;

  // Writes outstanding at the port
  reg     [    ROOM_W-1:0] wr_room;
  reg                      wr_room_any;
  wire                     wr_b_take;

  // W port
  wire                     w_take;
  wire                     w_stage;
  wire                     stg_w_room;
  wire                     stg_aw_room;
  wire                     stg_busy;
  wire    [           2:0] stg_cnt;
  wire                     stg_last;
  wire    [           6:0] stg_len;
  wire    [         100:0] wr_aw_hdr;
  wire                     w_open;
  wire                     aw_open;

  // B output
  wire                     bq_in_valid;
  wire                     bq_in_ready;
  wire    [   BBEAT_W-1:0] bq_in_data;
  wire                     bq_out_valid;
  wire    [   BBEAT_W-1:0] bq_out_data;
  wire    [   BBEAT_W-1:0] bq_out_fields;
  wire                     b_fwd;
  reg                      trk_valid_s1;
  reg     [           7:0] trk_id_s1;

  // Drain engine
  reg     [           1:0] drn_state;
  reg     [           7:0] drn_id;
  reg     [     TAG_W-1:0] drn_pick_tag;
  reg                      drn_pick_any;
  wire                     drn_push;
  wire                     wr_unused;

  // Burst balance: positive when accepted AWs still wait for their data
  assign wr_balance = wr_aw_count - wr_wlast_count;
  assign wr_need_data = ~wr_balance[CNT_W-1] & (wr_balance != {CNT_W{1'b0}});
  assign wr_need_aw = wr_balance[CNT_W-1];
  assign wr_ahead_full = (wr_balance == (~AHEAD_MAX + 9'd1));

  // AW acceptance
  assign aw_open = axs_recover ? (wr_need_aw | ((wr_balance == {CNT_W{1'b0}}) & wr_w_mid)) :
      ~pwr_port_block;
  assign s_axi_awready = lrst_n & aw_open & wr_alloc_ok & wr_room_any &
      (axs_err_mode | stg_aw_room);
  assign wr_push = s_axi_awvalid & s_axi_awready;

  // A tag is freed as its B enters the B queue, so writes are also counted
  // from AW to the B handshake, as for reads
  assign wr_b_take = s_axi_bvalid & s_axi_bready;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wr_room     <= CD_WR_TAGS[ROOM_W-1:0];
      wr_room_any <= 1'b1;
    end else if (wr_push && !wr_b_take) begin
      wr_room     <= wr_room - 1'b1;
      wr_room_any <= (wr_room != {{(ROOM_W - 1) {1'b0}}, 1'b1});
    end else if (wr_b_take && !wr_push) begin
      wr_room     <= wr_room + 1'b1;
      wr_room_any <= 1'b1;
    end
  end

  assign wr_aw_hdr = {
    s_axi_awuser,
    s_axi_awregion,
    s_axi_awqos,
    s_axi_awprot,
    s_axi_awcache,
    s_axi_awlock,
    s_axi_awburst,
    s_axi_awsize,
    s_axi_awlen,
    s_axi_awaddr,
    s_axi_awid,
    CD_OP_AW
  };

  // W acceptance; beats of a burst already started or already announced
  // are taken even while the port is blocked
  assign w_open = axs_recover ? (wr_need_data | wr_w_mid) :
      ((~pwr_port_block | wr_need_data | wr_w_mid) & (~wr_ahead_full | wr_w_mid));
  assign s_axi_wready = lrst_n & w_open & (axs_err_mode | stg_w_room);
  assign w_take = s_axi_wvalid & s_axi_wready;
  assign w_stage = w_take & ~axs_err_mode;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wr_aw_count    <= {CNT_W{1'b0}};
      wr_wlast_count <= {CNT_W{1'b0}};
      wr_w_mid       <= 1'b0;
    end else begin
      if (wr_push) begin
        wr_aw_count <= wr_aw_count + 1'b1;
      end
      if (w_take) begin
        wr_w_mid <= ~s_axi_wlast;
        if (s_axi_wlast) begin
          wr_wlast_count <= wr_wlast_count + 1'b1;
        end
      end
    end
  end

  cd_axs_wstage u_stage (
      .lclk            (lclk),
      .lrst_n          (lrst_n),
      .stg_flush       (axs_err_mode),
      .stg_w_room      (stg_w_room),
      .stg_w_push      (w_stage),
      .stg_w_data      (s_axi_wdata),
      .stg_w_strb      (s_axi_wstrb),
      .stg_w_last      (s_axi_wlast),
      .stg_w_user      (s_axi_wuser),
      .stg_aw_room     (stg_aw_room),
      .stg_aw_push     (wr_push & ~axs_err_mode),
      .stg_aw_hdr      (wr_aw_hdr),
      .axs_pck_wr_valid(axs_pck_wr_valid),
      .axs_pck_wr_data (axs_pck_wr_data),
      .axs_pck_wr_cnt  (stg_cnt),
      .axs_pck_wr_last (stg_last),
      .axs_pck_wr_len  (stg_len),
      .pck_axs_wr_ready(pck_axs_wr_ready),
      .axs_pck_wr_next_valid(axs_pck_wr_next_valid),
      .axs_pck_wr_next_data(axs_pck_wr_next_data),
      .axs_pck_wr_next_cnt(axs_pck_wr_next_cnt),
      .axs_pck_wr_next_last(axs_pck_wr_next_last),
      .axs_pck_wr_next_len(axs_pck_wr_next_len),
      .pck_axs_wr_next_ready(pck_axs_wr_next_ready),
      .stg_busy        (stg_busy)
  );

  // Message fields are zero while the valid is low, to leave reset with
  // known control outputs
  assign axs_pck_wr_cnt  = stg_cnt & {3{axs_pck_wr_valid}};
  assign axs_pck_wr_last = stg_last & axs_pck_wr_valid;
  assign axs_pck_wr_len  = stg_len & {7{axs_pck_wr_valid}};

  // Tag lists
  assign wr_pop = trk_valid_s1;
  assign wr_pop_id = trk_id_s1;

  cd_axs_idlist #(
      .TAGS (CD_WR_TAGS),
      .TAG_W(TAG_W),
      .ID_W (8)
  ) u_list (
      .clk          (lclk),
      .rst_n        (lrst_n),
      .idl_alloc_ok (wr_alloc_ok),
      .idl_alloc_tag(wr_alloc_tag),
      .idl_push     (wr_push),
      .idl_push_id  (s_axi_awid),
      .idl_look     (wr_pop),
      .idl_pop      (wr_pop),
      .idl_look_id  (wr_pop_id),
      .idl_look_tag (wr_look_tag),
      .idl_tag_busy (wr_tag_busy),
      .idl_any      (wr_any),
      .idl_settled  (wr_settled)
  );

  // Writes whose WLAST has not been accepted, oldest first. An AW whose
  // WLAST came first, or comes in the same cycle with nothing older waiting,
  // has its data at once. The queue never fills, because every entry holds a
  // busy tag.
  assign wr_wlast_take = w_take & s_axi_wlast;
  assign wr_data_first = wr_need_aw | ((wr_balance == {CNT_W{1'b0}}) & wr_wlast_take);
  assign pend_push = wr_push & ~wr_data_first;
  assign pend_pop = wr_wlast_take & wr_need_data;

  cd_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(CD_WR_TAGS)
  ) u_pend (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (pend_push),
      .in_ready (pend_ready),
      .in_data  (wr_alloc_tag),
      .out_valid(pend_valid),
      .out_ready(pend_pop),
      .out_data (pend_tag),
      .count    (pend_count_unused)
  );

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wr_has_data <= {CD_WR_TAGS{1'b0}};
    end else begin
      if (wr_push) begin
        wr_has_data[wr_alloc_tag] <= wr_data_first;
      end
      if (pend_pop) begin
        wr_has_data[pend_tag] <= 1'b1;
      end
    end
  end

  // ID per tag, read by the drain engine at the tag it is about to pick
  cd_ram_1r1w #(
      .DEPTH (CD_WR_TAGS),
      .WIDTH (8),
      .ADDR_W(TAG_W),
      .MACRO (1)
  ) u_id_tab (
      .clk    (lclk),
      .wr_en  (wr_push),
      .wr_addr(wr_alloc_tag),
      .wr_data(s_axi_awid),
      .rd_en  (drn_state == DRN_IDLE),
      .rd_addr(drn_pick_tag),
      .rd_data(wr_id_rd)
  );

  assign wr_done = wr_tag_busy & wr_has_data;

  always @(*) begin
    drn_pick_tag = {TAG_W{1'b0}};
    drn_pick_any = 1'b0;
    for (pick_index = CD_WR_TAGS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (wr_done[pick_index]) begin
        drn_pick_tag = pick_index[TAG_W-1:0];
        drn_pick_any = 1'b1;
      end
    end
  end

  // B output queue
  assign b_fwd = upk_axs_b_valid & bq_in_ready & ~axs_err_mode;
  assign axs_upk_b_ready = axs_err_mode | bq_in_ready;
  assign drn_push = (drn_state == DRN_EMIT) & bq_in_ready;
  assign bq_in_valid = b_fwd | drn_push;
  assign bq_in_data = drn_push ? {8'd0, RESP_SLVERR, drn_id} :
      {upk_axs_b_user, upk_axs_b_resp, upk_axs_b_id};

  cd_fifo #(
      .WIDTH(BBEAT_W),
      .DEPTH(2)
  ) u_bq (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (bq_in_valid),
      .in_ready (bq_in_ready),
      .in_data  (bq_in_data),
      .out_valid(bq_out_valid),
      .out_ready(s_axi_bready),
      .out_data (bq_out_data),
      .count    (bq_count_unused)
  );

  // The queue has no reset on its words, so the fields are zero while BVALID
  // is low, to leave reset with known control outputs
  assign bq_out_fields = bq_out_data & {BBEAT_W{bq_out_valid}};

  assign s_axi_bvalid = bq_out_valid;
  assign s_axi_bid    = bq_out_fields[7:0];
  assign s_axi_bresp  = bq_out_fields[9:8];
  assign s_axi_buser  = bq_out_fields[17:10];

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      trk_valid_s1 <= 1'b0;
      trk_id_s1    <= 8'd0;
    end else begin
      trk_valid_s1 <= bq_in_valid & bq_in_ready;
      trk_id_s1    <= bq_in_data[7:0];
    end
  end

  // Drain engine: one SLVERR response per completed write
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      drn_state <= DRN_IDLE;
      drn_id    <= 8'd0;
    end else begin
      case (drn_state)
        DRN_IDLE: begin
          if (axs_err_mode && drn_pick_any && wr_settled && !trk_valid_s1) begin
            drn_state <= DRN_PICK;
          end
        end
        DRN_PICK: begin
          drn_id    <= wr_id_rd;
          drn_state <= DRN_EMIT;
        end
        DRN_EMIT: begin
          if (bq_in_ready) begin
            drn_state <= DRN_WAIT;
          end
        end
        default: begin
          drn_state <= DRN_IDLE;
        end
      endcase
    end
  end

  assign axs_wr_slverr = drn_push;
  assign axs_pck_wr_busy = stg_busy;

  assign axs_wr_busy = wr_any | stg_busy | bq_out_valid | trk_valid_s1;
  assign axs_wr_settled = (wr_balance == {CNT_W{1'b0}}) & ~wr_w_mid;
  assign wr_unused = ^{wr_look_tag, pend_ready, pend_valid, pend_count_unused};

endmodule
