// Read half of the AXI subordinate. Every accepted AR takes a tag in the read
// table and is offered as an AR message the next cycle. R messages are
// unpacked beat by beat onto s_axi_r, and each pushed beat looks up the oldest
// tag of its ID one cycle later and counts against it the cycle after. In
// error mode the upk side is drained and dropped, and a small engine completes
// every outstanding tag with SLVERR.

module cd_axs_rd (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         axs_err_mode,
    input  wire         axs_rd_open,
    input  wire [  7:0] s_axi_arid,
    input  wire [ 47:0] s_axi_araddr,
    input  wire [  7:0] s_axi_arlen,
    input  wire [  2:0] s_axi_arsize,
    input  wire [  1:0] s_axi_arburst,
    input  wire         s_axi_arlock,
    input  wire [  3:0] s_axi_arcache,
    input  wire [  2:0] s_axi_arprot,
    input  wire [  3:0] s_axi_arqos,
    input  wire [  3:0] s_axi_arregion,
    input  wire [  7:0] s_axi_aruser,
    input  wire         s_axi_arvalid,
    output wire         s_axi_arready,
    output wire [  7:0] s_axi_rid,
    output wire [511:0] s_axi_rdata,
    output wire [  1:0] s_axi_rresp,
    output wire         s_axi_rlast,
    output wire [  7:0] s_axi_ruser,
    output wire         s_axi_rvalid,
    input  wire         s_axi_rready,
    output wire         axs_pck_rd_valid,
    output wire [511:0] axs_pck_rd_data,
    output wire [  2:0] axs_pck_rd_cnt,
    output wire         axs_pck_rd_last,
    output wire [  6:0] axs_pck_rd_len,
    input  wire         pck_axs_rd_ready,
    input  wire         upk_axs_rsp_valid,
    input  wire [511:0] upk_axs_rsp_data,
    input  wire [  2:0] upk_axs_rsp_cnt,
    input  wire [127:0] upk_axs_rsp_hdr,
    input  wire         upk_axs_rsp_first,
    input  wire         upk_axs_rsp_last,
    output wire         axs_upk_rsp_ready,
    output wire         axs_rd_busy,
    output wire         axs_rd_slverr
);

  `include "cd_msg_defs.vh"

  localparam integer TAG_W = 7;
  localparam integer ROOM_W = 8;
  localparam integer ARHDR_W = 101;
  localparam integer RBEAT_W = 512 + 8 + 2 + 1 + 8;
  localparam integer SEG_W = CD_R_SEG_W;
  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam [2:0] DRN_IDLE = 3'd0;
  localparam [2:0] DRN_PICK = 3'd1;
  localparam [2:0] DRN_ID = 3'd2;
  localparam [2:0] DRN_LOOK = 3'd3;
  localparam [2:0] DRN_LOAD = 3'd4;
  localparam [2:0] DRN_LEFT = 3'd5;
  localparam [2:0] DRN_EMIT = 3'd6;
  localparam [2:0] DRN_WAIT = 3'd7;

  wire    [           1:0] arq_count_unused;
  wire    [           1:0] rq_count_unused;
  // Read table: ARLEN and ID in one RAM, beats returned in another
  wire                     rd_tab_rd_en;
  wire    [     TAG_W-1:0] rd_tab_rd_tag;
  wire    [          15:0] rd_tab_rd_data;

  wire                     rd_alloc_ok;
  wire    [     TAG_W-1:0] rd_alloc_tag;
  wire                     rd_push;
  wire                     rd_pop;
  wire                     rd_look;
  wire    [           7:0] rd_look_id;
  wire    [     TAG_W-1:0] rd_look_tag;
  wire    [CD_RD_TAGS-1:0] rd_tag_busy;
  wire                     rd_any;
  wire                     rd_settled;

  // Reads outstanding at the port
  reg     [    ROOM_W-1:0] rd_room;
  reg                      rd_room_any;
  wire                     rd_last_take;

  // AR message queue
  wire                     arq_in_ready;
  wire                     arq_out_valid;
  wire    [   ARHDR_W-1:0] arq_out_data;
  wire    [   ARHDR_W-1:0] rd_ar_hdr;

  // R output queue
  wire                     rq_in_valid;
  wire                     rq_in_ready;
  wire    [   RBEAT_W-1:0] rq_in_data;
  wire                     rq_out_valid;
  wire    [   RBEAT_W-1:0] rq_out_data;
  wire    [          18:0] rq_out_fields;

  // Message unpack
  reg                      rsp_in_msg;
  reg     [           1:0] rsp_seg_left;
  reg     [           3:0] rsp_beat;
  reg     [     SEG_W-1:0] rsp_seg          [           0:3];
  wire    [     SEG_W-1:0] rsp_src_seg      [           0:3];
  wire    [           1:0] rsp_cur_left;
  wire    [           3:0] rsp_cur_beat;
  wire    [           7:0] rsp_cur_id;
  wire    [           1:0] rsp_cur_resp;
  wire    [           7:0] rsp_cur_user;
  wire    [           3:0] rsp_cur_beats;
  wire                     rsp_cur_last;
  wire                     rsp_seg_end;
  wire                     rsp_data_take;
  wire                     rsp_fwd;

  // Tracking stage
  reg                      trk_valid_s1;
  reg     [           7:0] trk_id_s1;
  reg                      trk_last_s1;
  reg                      trk_count_s2;

  // Beats returned per tag
  reg     [CD_RD_TAGS-1:0] cnt_fresh;
  reg                      cnt_valid_s3;
  reg     [     TAG_W-1:0] cnt_tag_s3;
  reg                      cnt_fresh_s3;
  reg                      cnt_fwd_valid;
  reg     [     TAG_W-1:0] cnt_fwd_tag;
  reg     [           7:0] cnt_fwd_value;
  wire                     cnt_rd_en;
  wire    [           7:0] cnt_rd_data;
  wire    [           7:0] cnt_now;
  wire    [           7:0] cnt_next;

  // Drain engine
  reg     [           2:0] drn_state;
  reg     [           7:0] drn_id;
  reg     [           7:0] drn_left;
  reg     [     TAG_W-1:0] drn_pick_tag;
  wire                     drn_push;
  integer                  pick_index;
  wire                     rd_unused;

  genvar seg_index;

  // AR acceptance
  assign s_axi_arready = lrst_n & axs_rd_open & rd_alloc_ok & rd_room_any &
      (axs_err_mode | arq_in_ready);
  assign rd_push = s_axi_arvalid & s_axi_arready;

  // A tag is freed as its RLAST beat enters the R queue, so with RREADY low
  // the tags alone would let two more reads in. We count reads from AR to the
  // RLAST handshake as well, and keep the room flag in a register.
  assign rd_last_take = s_axi_rvalid & s_axi_rready & s_axi_rlast;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rd_room     <= CD_RD_TAGS[ROOM_W-1:0];
      rd_room_any <= 1'b1;
    end else if (rd_push && !rd_last_take) begin
      rd_room     <= rd_room - 1'b1;
      rd_room_any <= (rd_room != {{(ROOM_W - 1) {1'b0}}, 1'b1});
    end else if (rd_last_take && !rd_push) begin
      rd_room     <= rd_room + 1'b1;
      rd_room_any <= 1'b1;
    end
  end

  assign rd_ar_hdr = {
    s_axi_aruser,
    s_axi_arregion,
    s_axi_arqos,
    s_axi_arprot,
    s_axi_arcache,
    s_axi_arlock,
    s_axi_arburst,
    s_axi_arsize,
    s_axi_arlen,
    s_axi_araddr,
    s_axi_arid,
    CD_OP_AR
  };

  cd_fifo #(
      .WIDTH(ARHDR_W),
      .DEPTH(2)
  ) u_arq (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (rd_push & ~axs_err_mode),
      .in_ready (arq_in_ready),
      .in_data  (rd_ar_hdr),
      .out_valid(arq_out_valid),
      .out_ready(pck_axs_rd_ready | axs_err_mode),
      .out_data (arq_out_data),
      .count    (arq_count_unused)
  );

  assign axs_pck_rd_valid = arq_out_valid & ~axs_err_mode;
  assign axs_pck_rd_data = {{(512 - ARHDR_W) {1'b0}}, arq_out_data};
  assign axs_pck_rd_cnt = 3'd1;
  assign axs_pck_rd_last = 1'b1;
  assign axs_pck_rd_len = 7'd1;

  // Tag lists
  assign rd_look = trk_valid_s1 | (drn_state == DRN_LOOK);
  assign rd_pop = trk_valid_s1 & trk_last_s1;
  assign rd_look_id = trk_valid_s1 ? trk_id_s1 : drn_id;

  cd_axs_idlist #(
      .TAGS (CD_RD_TAGS),
      .TAG_W(TAG_W),
      .ID_W (8)
  ) u_list (
      .clk          (lclk),
      .rst_n        (lrst_n),
      .idl_alloc_ok (rd_alloc_ok),
      .idl_alloc_tag(rd_alloc_tag),
      .idl_push     (rd_push),
      .idl_push_id  (s_axi_arid),
      .idl_look     (rd_look),
      .idl_pop      (rd_pop),
      .idl_look_id  (rd_look_id),
      .idl_look_tag (rd_look_tag),
      .idl_tag_busy (rd_tag_busy),
      .idl_any      (rd_any),
      .idl_settled  (rd_settled)
  );

  // The drain engine is the only reader of the table
  assign rd_tab_rd_en  = (drn_state == DRN_PICK) | (drn_state == DRN_LOAD);
  assign rd_tab_rd_tag = (drn_state == DRN_PICK) ? drn_pick_tag : rd_look_tag;

  cd_ram_1r1w #(
      .DEPTH (CD_RD_TAGS),
      .WIDTH (16),
      .ADDR_W(TAG_W),
      .MACRO (1)
  ) u_tab (
      .clk    (lclk),
      .wr_en  (rd_push),
      .wr_addr(rd_alloc_tag),
      .wr_data({s_axi_arlen, s_axi_arid}),
      .rd_en  (rd_tab_rd_en),
      .rd_addr(rd_tab_rd_tag),
      .rd_data(rd_tab_rd_data)
  );

  // Beats returned, counted by a read-modify-write over two cycles. The count
  // pipeline and the drain engine both read at rd_look_tag, never in the same
  // cycle. A tag counts from zero after its push without a write, because its
  // fresh flag masks the old word until the first count. A read beside the
  // write of the same tag misses it, so the last write is forwarded.
  assign cnt_rd_en = trk_count_s2 | (drn_state == DRN_LOAD);

  cd_ram_1r1w #(
      .DEPTH (CD_RD_TAGS),
      .WIDTH (8),
      .ADDR_W(TAG_W),
      .MACRO (1)
  ) u_cnt (
      .clk    (lclk),
      .wr_en  (cnt_valid_s3),
      .wr_addr(cnt_tag_s3),
      .wr_data(cnt_next),
      .rd_en  (cnt_rd_en),
      .rd_addr(rd_look_tag),
      .rd_data(cnt_rd_data)
  );

  assign cnt_now = (cnt_fwd_valid && cnt_fwd_tag == cnt_tag_s3) ? cnt_fwd_value :
      cnt_fresh_s3 ? 8'd0 : cnt_rd_data;
  assign cnt_next = cnt_now + 8'd1;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      cnt_fresh     <= {CD_RD_TAGS{1'b0}};
      cnt_valid_s3  <= 1'b0;
      cnt_tag_s3    <= {TAG_W{1'b0}};
      cnt_fresh_s3  <= 1'b0;
      cnt_fwd_valid <= 1'b0;
      cnt_fwd_tag   <= {TAG_W{1'b0}};
      cnt_fwd_value <= 8'd0;
    end else begin
      if (rd_push) begin
        cnt_fresh[rd_alloc_tag] <= 1'b1;
      end
      if (cnt_valid_s3) begin
        cnt_fresh[cnt_tag_s3] <= 1'b0;
      end
      cnt_valid_s3  <= trk_count_s2;
      cnt_fwd_valid <= cnt_valid_s3;
      cnt_fwd_value <= cnt_next;
      if (cnt_rd_en) begin
        cnt_tag_s3   <= rd_look_tag;
        cnt_fresh_s3 <= cnt_fresh[rd_look_tag];
      end
      if (cnt_valid_s3) begin
        cnt_fwd_tag <= cnt_tag_s3;
      end
    end
  end

  // R message unpack. The header comes beside the first data beat, so that
  // beat takes its segment from the header and the rest from the held copy.
  generate
    for (seg_index = 0; seg_index < 4; seg_index = seg_index + 1) begin : g_src
      assign rsp_src_seg[seg_index] = upk_axs_rsp_first ?
          upk_axs_rsp_hdr[CD_R_SEG_LSB+SEG_W*seg_index+:SEG_W] : rsp_seg[seg_index];
    end
  endgenerate

  assign rsp_cur_left  = upk_axs_rsp_first ? upk_axs_rsp_hdr[CD_R_NSEG_LSB+:2] : rsp_seg_left;
  assign rsp_cur_beat  = upk_axs_rsp_first ? 4'd0 : rsp_beat;
  assign rsp_cur_id    = rsp_src_seg[0][CD_RSEG_ID_LSB+:8];
  assign rsp_cur_resp  = rsp_src_seg[0][CD_RSEG_RESP_LSB+:2];
  assign rsp_cur_user  = rsp_src_seg[0][CD_RSEG_USER_LSB+:8];
  assign rsp_cur_beats = rsp_src_seg[0][CD_RSEG_BEATS_LSB+:4];
  assign rsp_cur_last  = rsp_src_seg[0][CD_RSEG_LAST_BIT];
  assign rsp_seg_end   = (rsp_cur_beat == rsp_cur_beats);

  assign rsp_data_take = upk_axs_rsp_valid & rq_in_ready & ~axs_err_mode;
  assign axs_upk_rsp_ready = axs_err_mode | rq_in_ready;
  assign rsp_fwd = rsp_data_take;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rsp_in_msg   <= 1'b0;
      rsp_seg_left <= 2'd0;
      rsp_beat     <= 4'd0;
    end else if (axs_err_mode) begin
      rsp_in_msg   <= 1'b0;
      rsp_seg_left <= 2'd0;
      rsp_beat     <= 4'd0;
    end else if (rsp_data_take) begin
      if (rsp_seg_end) begin
        rsp_beat     <= 4'd0;
        rsp_seg_left <= rsp_cur_left - 2'd1;
        rsp_in_msg   <= (rsp_cur_left != 2'd0);
      end else begin
        rsp_beat     <= rsp_cur_beat + 4'd1;
        rsp_seg_left <= rsp_cur_left;
        rsp_in_msg   <= 1'b1;
      end
    end
  end

  // Segment descriptors shift down as each segment ends
  generate
    for (seg_index = 0; seg_index < 4; seg_index = seg_index + 1) begin : g_seg
      always @(posedge lclk) begin
        if (rsp_data_take) begin
          if (rsp_seg_end && seg_index < 3) begin
            rsp_seg[seg_index] <= rsp_src_seg[(seg_index+1)%4];
          end else begin
            rsp_seg[seg_index] <= rsp_src_seg[seg_index];
          end
        end
      end
    end
  endgenerate

  // R output queue, shared by forwarded and drained beats
  assign drn_push = (drn_state == DRN_EMIT) & rq_in_ready;
  assign rq_in_valid = rsp_fwd | drn_push;
  assign rq_in_data = drn_push ?
      {8'd0, drn_left == 8'd0, RESP_SLVERR, drn_id, 512'd0} :
      {rsp_cur_user, rsp_seg_end & rsp_cur_last, rsp_cur_resp, rsp_cur_id, upk_axs_rsp_data};

  cd_fifo #(
      .WIDTH(RBEAT_W),
      .DEPTH(2)
  ) u_rq (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (rq_in_valid),
      .in_ready (rq_in_ready),
      .in_data  (rq_in_data),
      .out_valid(rq_out_valid),
      .out_ready(s_axi_rready),
      .out_data (rq_out_data),
      .count    (rq_count_unused)
  );

  // The queue has no reset on its words, so every field but the data is zero
  // while RVALID is low, to leave reset with known control outputs
  assign rq_out_fields = rq_out_data[530:512] & {19{rq_out_valid}};

  assign s_axi_rvalid = rq_out_valid;
  assign s_axi_rdata  = rq_out_data[511:0];
  assign s_axi_rid    = rq_out_fields[7:0];
  assign s_axi_rresp  = rq_out_fields[9:8];
  assign s_axi_rlast  = rq_out_fields[10];
  assign s_axi_ruser  = rq_out_fields[18:11];

  // Tracking, one cycle behind the push, and the beat count one more
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      trk_valid_s1 <= 1'b0;
      trk_id_s1    <= 8'd0;
      trk_last_s1  <= 1'b0;
      trk_count_s2 <= 1'b0;
    end else begin
      trk_valid_s1 <= rq_in_valid & rq_in_ready;
      trk_id_s1    <= rq_in_data[519:512];
      trk_last_s1  <= rq_in_data[522];
      trk_count_s2 <= trk_valid_s1 & ~trk_last_s1;
    end
  end

  // Drain engine: pick a busy tag, complete the oldest tag of its ID
  always @(*) begin
    drn_pick_tag = {TAG_W{1'b0}};
    for (pick_index = CD_RD_TAGS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (rd_tag_busy[pick_index]) begin
        drn_pick_tag = pick_index[TAG_W-1:0];
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      drn_state <= DRN_IDLE;
      drn_id    <= 8'd0;
      drn_left  <= 8'd0;
    end else begin
      case (drn_state)
        DRN_IDLE: begin
          if (axs_err_mode && rd_any && rd_settled && !trk_valid_s1 && !rsp_fwd) begin
            drn_state <= DRN_PICK;
          end
        end
        DRN_PICK: begin
          drn_state <= DRN_ID;
        end
        DRN_ID: begin
          drn_id    <= rd_tab_rd_data[7:0];
          drn_state <= DRN_LOOK;
        end
        DRN_LOOK: begin
          drn_state <= DRN_LOAD;
        end
        DRN_LOAD: begin
          drn_state <= DRN_LEFT;
        end
        DRN_LEFT: begin
          drn_left  <= rd_tab_rd_data[15:8] - cnt_now;
          drn_state <= DRN_EMIT;
        end
        DRN_EMIT: begin
          if (rq_in_ready) begin
            drn_left <= drn_left - 8'd1;
            if (drn_left == 8'd0) begin
              drn_state <= DRN_WAIT;
            end
          end
        end
        default: begin
          drn_state <= DRN_IDLE;
        end
      endcase
    end
  end

  assign axs_rd_slverr = drn_push & (drn_left == 8'd0);
  assign rd_unused = ^{
    upk_axs_rsp_cnt,
    upk_axs_rsp_last,
    upk_axs_rsp_hdr[CD_R_NSEG_LSB-1:0],
    upk_axs_rsp_hdr[127:CD_R_SEG_LSB+4*SEG_W]
  };
  assign axs_rd_busy = rd_any | arq_out_valid | rq_out_valid | rsp_in_msg | trk_valid_s1 |
      trk_count_s2 | cnt_valid_s3;

endmodule
