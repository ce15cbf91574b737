// Read data staging and R message builder. R beats go into the shared segment
// stager, keyed on RID, RRESP and RUSER, which cuts them at RLAST or 16 beats.
// Segments sit in arrival order, so one R message takes up to four queued
// segments of at most 16 beats in all, and the shared builder reads their data
// in one run.

module cd_axm_rstage (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         stg_flush,
    input  wire         stg_excl,
    input  wire [  7:0] m_axi_rid,
    input  wire [511:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire [  7:0] m_axi_ruser,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    output wire         axm_pck_rsp_valid,
    output wire [511:0] axm_pck_rsp_data,
    output wire [  2:0] axm_pck_rsp_cnt,
    output wire         axm_pck_rsp_last,
    output wire [  6:0] axm_pck_rsp_len,
    input  wire         pck_axm_rsp_ready,
    output wire         axm_pck_rsp_next_valid,
    output wire [511:0] axm_pck_rsp_next_data,
    output wire [  2:0] axm_pck_rsp_next_cnt,
    output wire         axm_pck_rsp_next_last,
    output wire [  6:0] axm_pck_rsp_next_len,
    input  wire         pck_axm_rsp_next_ready,
    output wire         stg_busy
);

  `include "cd_msg_defs.vh"

  localparam integer KEY_W = 18;
  localparam integer DESC_W = KEY_W + 15;
  localparam integer QDESC_W = KEY_W + 12;
  localparam integer QUEUE = 8;
  localparam [4:0] MSG_BEATS_MAX = 5'd16;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_EXOKAY = 2'b01;

  // Ingest
  wire [        1:0] r_resp;
  wire               r_take;
  wire               stg_room;
  wire               stg_desc_valid;
  wire [ DESC_W-1:0] stg_desc_data;
  wire               stg_desc_ready;
  wire [      511:0] side_rd_unused;
  wire               stg_seg_busy;
  wire               desc_unused;

  // Segment queue with a look at its first four entries
  reg  [QDESC_W-1:0] q_desc               [0:QUEUE-1];
  reg  [        2:0] q_wr_ptr;
  reg  [        2:0] q_rd_ptr;
  reg  [        3:0] q_count;
  wire               q_push;
  wire [QDESC_W-1:0] q_head               [      0:3];
  wire [        4:0] q_beats              [      0:3];
  wire [        5:0] q_sum2;
  wire [        6:0] q_sum3;
  wire [        6:0] q_sum4;
  wire               q_take2;
  wire               q_take3;
  wire               q_take4;
  wire [        2:0] q_take;
  wire [        4:0] q_total;
  reg  [      127:0] bld_hdr;

  // Builder
  wire               bld_low;
  wire               bld_full;
  wire               bld_msg_valid;
  wire               bld_msg_ready;
  wire               bld_start_msg;
  wire               bld_data_issue;
  wire [        5:0] bld_addr;
  wire [      511:0] ram_rd_data;
  wire               bld_side_rd_unused;
  wire [        3:0] bld_side_addr_unused;
  wire               bld_busy;

  genvar look_index;
  integer seg_index;

  // EXOKAY for the beats of the exclusive read
  assign r_resp = (stg_excl && m_axi_rresp == RESP_OKAY) ? RESP_EXOKAY : m_axi_rresp;

  assign m_axi_rready = stg_flush | stg_room;
  assign r_take = m_axi_rvalid & m_axi_rready & ~stg_flush;

  // Staging RAM and segment cutting
  cd_seg_stage #(
      .KEY_W (KEY_W),
      .SIDE  (0),
      .DESC_W(DESC_W)
  ) u_seg (
      .lclk            (lclk),
      .lrst_n          (lrst_n),
      .stg_flush       (stg_flush),
      .stg_quiet       (1'b0),
      .stg_room        (stg_room),
      .stg_push        (r_take),
      .stg_data        (m_axi_rdata),
      .stg_mask        ({64{1'b1}}),
      .stg_last        (m_axi_rlast),
      .stg_key         ({m_axi_ruser, r_resp, m_axi_rid}),
      .stg_gap         (1'b0),
      .stg_desc_valid  (stg_desc_valid),
      .stg_desc_data   (stg_desc_data),
      .stg_desc_ready  (stg_desc_ready),
      .stg_data_rd_en  (bld_data_issue),
      .stg_data_rd_addr(bld_addr),
      .stg_data_rd_data(ram_rd_data),
      .stg_side_rd_en  (1'b0),
      .stg_side_rd_addr(4'd0),
      .stg_side_rd_data(side_rd_unused),
      .stg_busy        (stg_seg_busy)
  );

  assign stg_desc_ready = q_count != QUEUE[3:0];
  assign q_push = stg_desc_valid & stg_desc_ready;
  assign desc_unused = ^{
    stg_desc_data[DESC_W-1:QDESC_W],
    stg_desc_data[10],
    side_rd_unused,
    bld_side_rd_unused,
    bld_side_addr_unused
  };

  // Segment queue
  generate
    for (look_index = 0; look_index < 4; look_index = look_index + 1) begin : g_look
      localparam [2:0] LOOK_OFFSET = look_index;
      wire [2:0] look_ptr;
      assign look_ptr = q_rd_ptr + LOOK_OFFSET;
      assign q_head[look_index] = q_desc[look_ptr];
      assign q_beats[look_index] = {1'b0, q_head[look_index][9:6]} + 5'd1;
    end
  endgenerate

  assign q_sum2 = {1'b0, q_beats[0]} + {1'b0, q_beats[1]};
  assign q_sum3 = {1'b0, q_sum2} + {2'b0, q_beats[2]};
  assign q_sum4 = q_sum3 + {2'b0, q_beats[3]};
  assign q_take2 = (q_count >= 4'd2) & (q_sum2 <= {1'b0, MSG_BEATS_MAX});
  assign q_take3 = q_take2 & (q_count >= 4'd3) & (q_sum3 <= {2'b0, MSG_BEATS_MAX});
  assign q_take4 = q_take3 & (q_count >= 4'd4) & (q_sum4 <= {2'b0, MSG_BEATS_MAX});
  assign q_take = q_take4 ? 3'd4 : (q_take3 ? 3'd3 : (q_take2 ? 3'd2 : 3'd1));
  assign q_total = q_take4 ? q_sum4[4:0] : (q_take3 ? q_sum3[4:0] :
      (q_take2 ? q_sum2[4:0] : q_beats[0]));

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      q_wr_ptr <= 3'd0;
      q_rd_ptr <= 3'd0;
      q_count  <= 4'd0;
    end else if (stg_flush) begin
      q_wr_ptr <= 3'd0;
      q_rd_ptr <= 3'd0;
      q_count  <= 4'd0;
    end else begin
      if (q_push) begin
        q_wr_ptr <= q_wr_ptr + 3'd1;
      end
      if (bld_start_msg) begin
        q_rd_ptr <= q_rd_ptr + q_take;
      end
      q_count <= q_count + {3'd0, q_push} - (bld_start_msg ? {1'b0, q_take} : 4'd0);
    end
  end

  always @(posedge lclk) begin
    if (q_push) begin
      q_desc[q_wr_ptr] <= stg_desc_data[QDESC_W-1:0];
    end
  end

  // R header
  always @(*) begin
    bld_hdr = 128'd0;
    bld_hdr[7:0] = CD_OP_R;
    bld_hdr[CD_R_NSEG_LSB+:2] = q_take[1:0] - 2'd1;
    for (seg_index = 0; seg_index < 4; seg_index = seg_index + 1) begin
      if (seg_index < q_take) begin
        bld_hdr[CD_R_SEG_LSB+CD_R_SEG_W*seg_index+CD_RSEG_ID_LSB+:8] = q_head[seg_index][19:12];
        bld_hdr[CD_R_SEG_LSB+CD_R_SEG_W*seg_index+CD_RSEG_RESP_LSB+:2] = q_head[seg_index][21:20];
        bld_hdr[CD_R_SEG_LSB+CD_R_SEG_W*seg_index+CD_RSEG_USER_LSB+:8] = q_head[seg_index][29:22];
        bld_hdr[CD_R_SEG_LSB+CD_R_SEG_W*seg_index+CD_RSEG_BEATS_LSB+:4] = q_head[seg_index][9:6];
        bld_hdr[CD_R_SEG_LSB+CD_R_SEG_W*seg_index+CD_RSEG_LAST_BIT] = q_head[seg_index][11];
      end
    end
  end

  // Builder
  assign bld_full = q_take4 | (q_count > {1'b0, q_take}) | (q_total == MSG_BEATS_MAX);

  // While the builder still holds more than four beats for the packer, we
  // wait until the header can cover four segments or 16 beats, because a lone
  // 64-byte segment costs five slots against 17 for four. With four beats
  // left the next message starts, which is just early enough for its first
  // beat to be offered beside the last beat of this one.
  assign bld_msg_valid = (q_count != 4'd0) & (bld_low | bld_full);
  assign bld_start_msg = bld_msg_valid & bld_msg_ready;

  cd_msg_build #(
      .SIDE     (0),
      .LOW_BEATS(4)
  ) u_build (
      .lclk         (lclk),
      .lrst_n       (lrst_n),
      .bld_flush    (stg_flush),
      .msg_valid    (bld_msg_valid),
      .msg_ready    (bld_msg_ready),
      .msg_hdr      (bld_hdr),
      .msg_side_cnt (4'd0),
      .msg_side_slot(3'd0),
      .msg_start    (q_head[0][5:0]),
      .msg_beats    (q_total[3:0] - 4'd1),
      .data_rd_en   (bld_data_issue),
      .data_rd_addr (bld_addr),
      .data_rd_data (ram_rd_data),
      .side_rd_en   (bld_side_rd_unused),
      .side_rd_addr (bld_side_addr_unused),
      .side_rd_data (512'd0),
      .out_valid    (axm_pck_rsp_valid),
      .out_data     (axm_pck_rsp_data),
      .out_cnt      (axm_pck_rsp_cnt),
      .out_last     (axm_pck_rsp_last),
      .out_len      (axm_pck_rsp_len),
      .out_ready    (pck_axm_rsp_ready),
      .next_valid   (axm_pck_rsp_next_valid),
      .next_data    (axm_pck_rsp_next_data),
      .next_cnt     (axm_pck_rsp_next_cnt),
      .next_last    (axm_pck_rsp_next_last),
      .next_len     (axm_pck_rsp_next_len),
      .next_ready   (pck_axm_rsp_next_ready),
      .bld_low      (bld_low),
      .bld_busy     (bld_busy)
  );

  assign stg_busy = stg_seg_busy | (q_count != 4'd0) | bld_busy;

endmodule
