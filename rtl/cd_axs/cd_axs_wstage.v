// Write data staging and AW/WC message builder. W beats go into the shared
// segment stager, keyed on WUSER, which cuts them at WLAST or 16 beats and
// gathers the strobes into side rows. Once a segment (and, for the first
// segment of a burst, its AW) is complete, the builder offers header, side
// slots and data back to back.

module cd_axs_wstage (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         stg_flush,
    output wire         stg_w_room,
    input  wire         stg_w_push,
    input  wire [511:0] stg_w_data,
    input  wire [ 63:0] stg_w_strb,
    input  wire         stg_w_last,
    input  wire [  7:0] stg_w_user,
    output wire         stg_aw_room,
    input  wire         stg_aw_push,
    input  wire [100:0] stg_aw_hdr,
    output wire         axs_pck_wr_valid,
    output wire [511:0] axs_pck_wr_data,
    output wire [  2:0] axs_pck_wr_cnt,
    output wire         axs_pck_wr_last,
    output wire [  6:0] axs_pck_wr_len,
    input  wire         pck_axs_wr_ready,
    output wire         stg_busy
);

  `include "cd_msg_defs.vh"

  localparam integer AWHDR_W = 101;
  localparam integer DESC_W = 23;
  localparam integer MSG_W = 512 + 3 + 1 + 7;
  localparam integer MSGQ_DEPTH = 4;
  localparam [3:0] MSGQ_LIMIT = 4'd4;

  localparam [1:0] BLD_IDLE = 2'd0;
  localparam [1:0] BLD_SIDE = 2'd1;
  localparam [1:0] BLD_DATA = 2'd2;

  localparam [1:0] KIND_HDR = 2'd0;
  localparam [1:0] KIND_SIDE = 2'd1;
  localparam [1:0] KIND_DATA = 2'd2;

  wire [        2:0] desc_count_unused;
  wire [        4:0] awq_count_unused;

  // Staging
  wire               stg_seg_busy;

  // Descriptor and AW queues
  wire               desc_in_valid;
  wire [ DESC_W-1:0] desc_in_data;
  wire               desc_in_ready;
  wire               desc_out_valid;
  wire [ DESC_W-1:0] desc_out_data;
  wire               desc_pop;
  wire               awq_out_valid;
  wire [AWHDR_W-1:0] awq_out_data;
  wire               awq_pop;

  // Builder
  reg  [        1:0] bld_state;
  reg                bld_in_burst;
  reg  [        5:0] bld_start;
  reg  [        3:0] bld_beats;
  reg  [        2:0] bld_slot;
  reg                bld_last;
  reg  [        3:0] bld_beat;
  reg                bld_side_beat;
  wire [        5:0] dsc_start;
  wire [        3:0] dsc_beats;
  wire               dsc_side;
  wire               dsc_last;
  wire [        7:0] dsc_user;
  wire [        2:0] dsc_slot;
  wire [        3:0] dsc_nside;
  wire [        6:0] dsc_len;
  wire [        3:0] bld_nside;
  wire               bld_credit;
  wire               bld_start_msg;
  wire               bld_side_issue;
  wire               bld_data_issue;
  reg  [      127:0] bld_hdr;

  // Emission stage and message queue
  reg                emt_valid_s1;
  reg  [        1:0] emt_kind_s1;
  reg  [      127:0] emt_hdr_s1;
  reg  [        2:0] emt_cnt_s1;
  reg                emt_last_s1;
  reg  [        6:0] emt_len_s1;
  wire [      511:0] emt_data_s1;
  wire [      511:0] ram_rd_data;
  wire [      511:0] side_rd_data;
  wire               msgq_in_ready;
  wire               msgq_out_valid;
  wire [  MSG_W-1:0] msgq_out_data;
  wire [        2:0] msgq_count;
  wire               stg_unused;

  // Staging RAM and segment cutting
  cd_seg_stage #(
      .KEY_W     (8),
      .SIDE      (1),
      .IDLE_CLOSE(0),
      .DESC_W    (DESC_W)
  ) u_seg (
      .lclk            (lclk),
      .lrst_n          (lrst_n),
      .stg_flush       (stg_flush),
      .stg_idle_limit  (8'd0),
      .stg_room        (stg_w_room),
      .stg_push        (stg_w_push),
      .stg_data        (stg_w_data),
      .stg_mask        (stg_w_strb),
      .stg_last        (stg_w_last),
      .stg_key         (stg_w_user),
      .stg_desc_valid  (desc_in_valid),
      .stg_desc_data   (desc_in_data),
      .stg_desc_ready  (desc_in_ready),
      .stg_data_rd_en  (bld_data_issue),
      .stg_data_rd_addr(bld_start + {2'd0, bld_beat}),
      .stg_data_rd_data(ram_rd_data),
      .stg_side_rd_en  (bld_side_issue),
      .stg_side_rd_addr({bld_slot, bld_side_beat}),
      .stg_side_rd_data(side_rd_data),
      .stg_busy        (stg_seg_busy)
  );

  cd_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(6)
  ) u_desc (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (desc_in_valid),
      .in_ready (desc_in_ready),
      .in_data  (desc_in_data),
      .out_valid(desc_out_valid),
      .out_ready(desc_pop | stg_flush),
      .out_data (desc_out_data),
      .count    (desc_count_unused)
  );

  cd_fifo #(
      .WIDTH(AWHDR_W),
      .DEPTH(16)
  ) u_awq (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (stg_aw_push),
      .in_ready (stg_aw_room),
      .in_data  (stg_aw_hdr),
      .out_valid(awq_out_valid),
      .out_ready(awq_pop | stg_flush),
      .out_data (awq_out_data),
      .count    (awq_count_unused)
  );

  // Builder
  assign dsc_start = desc_out_data[5:0];
  assign dsc_beats = desc_out_data[9:6];
  assign dsc_side = desc_out_data[10];
  assign dsc_last = desc_out_data[11];
  assign dsc_user = desc_out_data[19:12];
  assign dsc_slot = desc_out_data[22:20];
  assign dsc_nside = dsc_side ? ({1'b0, dsc_beats[3:1]} + 4'd1) : 4'd0;
  assign dsc_len = 7'd1 + {3'd0, dsc_nside} + {1'b0, dsc_beats, 2'b00} + 7'd4;
  assign bld_nside = {1'b0, bld_beats[3:1]} + 4'd1;

  assign bld_credit = ({1'b0, msgq_count} + {3'd0, emt_valid_s1}) < MSGQ_LIMIT;
  assign bld_start_msg = (bld_state == BLD_IDLE) & desc_out_valid &
      (bld_in_burst | awq_out_valid) & bld_credit & ~stg_flush;
  assign bld_side_issue = (bld_state == BLD_SIDE) & bld_credit & ~stg_flush;
  assign bld_data_issue = (bld_state == BLD_DATA) & bld_credit & ~stg_flush;
  assign desc_pop = bld_start_msg;
  assign awq_pop = bld_start_msg & ~bld_in_burst;

  always @(*) begin
    bld_hdr = 128'd0;
    if (bld_in_burst) begin
      bld_hdr[7:0] = CD_OP_WC;
      bld_hdr[CD_WC_BEATS_LSB+:4] = dsc_beats;
      bld_hdr[CD_WC_SIDE_BIT] = dsc_side;
      bld_hdr[CD_WC_LAST_BIT] = dsc_last;
      bld_hdr[CD_WC_WUSER_LSB+:8] = dsc_user;
    end else begin
      bld_hdr[AWHDR_W-1:0] = awq_out_data;
      bld_hdr[CD_AW_BEATS_LSB+:4] = dsc_beats;
      bld_hdr[CD_AW_SIDE_BIT] = dsc_side;
      bld_hdr[CD_AW_LAST_BIT] = dsc_last;
      bld_hdr[CD_AW_WUSER_LSB+:8] = dsc_user;
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      bld_state     <= BLD_IDLE;
      bld_in_burst  <= 1'b0;
      bld_start     <= 6'd0;
      bld_beats     <= 4'd0;
      bld_slot      <= 3'd0;
      bld_last      <= 1'b0;
      bld_beat      <= 4'd0;
      bld_side_beat <= 1'b0;
    end else if (stg_flush) begin
      bld_state    <= BLD_IDLE;
      bld_in_burst <= 1'b0;
    end else begin
      case (bld_state)
        BLD_IDLE: begin
          if (bld_start_msg) begin
            bld_start     <= dsc_start;
            bld_beats     <= dsc_beats;
            bld_slot      <= dsc_slot;
            bld_last      <= dsc_last;
            bld_beat      <= 4'd0;
            bld_side_beat <= 1'b0;
            bld_state     <= dsc_side ? BLD_SIDE : BLD_DATA;
          end
        end
        BLD_SIDE: begin
          if (bld_side_issue) begin
            bld_side_beat <= 1'b1;
            if (bld_side_beat == bld_beats[3]) begin
              bld_state <= BLD_DATA;
            end
          end
        end
        BLD_DATA: begin
          if (bld_data_issue) begin
            bld_beat <= bld_beat + 4'd1;
            if (bld_beat == bld_beats) begin
              bld_state    <= BLD_IDLE;
              bld_in_burst <= ~bld_last;
            end
          end
        end
        default: begin
          bld_state <= BLD_IDLE;
        end
      endcase
    end
  end

  // Emission stage
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      emt_valid_s1 <= 1'b0;
      emt_kind_s1  <= KIND_HDR;
      emt_hdr_s1   <= 128'd0;
      emt_cnt_s1   <= 3'd0;
      emt_last_s1  <= 1'b0;
      emt_len_s1   <= 7'd0;
    end else begin
      emt_valid_s1 <= bld_start_msg | bld_side_issue | bld_data_issue;
      if (bld_start_msg) begin
        emt_kind_s1 <= KIND_HDR;
        emt_hdr_s1  <= bld_hdr;
        emt_cnt_s1  <= 3'd1;
        emt_last_s1 <= 1'b0;
        emt_len_s1  <= dsc_len;
      end else if (bld_side_issue) begin
        emt_kind_s1 <= KIND_SIDE;
        if (bld_side_beat) begin
          emt_cnt_s1 <= bld_nside[2:0] - 3'd4;
        end else begin
          emt_cnt_s1 <= (bld_nside > 4'd4) ? 3'd4 : bld_nside[2:0];
        end
        emt_last_s1 <= 1'b0;
      end else if (bld_data_issue) begin
        emt_kind_s1 <= KIND_DATA;
        emt_cnt_s1  <= 3'd4;
        emt_last_s1 <= (bld_beat == bld_beats);
      end
      if (stg_flush) begin
        emt_valid_s1 <= 1'b0;
      end
    end
  end

  assign emt_data_s1 = (emt_kind_s1 == KIND_HDR) ? {384'd0, emt_hdr_s1} :
      ((emt_kind_s1 == KIND_SIDE) ? side_rd_data : ram_rd_data);

  cd_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(MSGQ_DEPTH)
  ) u_msgq (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (emt_valid_s1),
      .in_ready (msgq_in_ready),
      .in_data  ({emt_len_s1, emt_last_s1, emt_cnt_s1, emt_data_s1}),
      .out_valid(msgq_out_valid),
      .out_ready(pck_axs_wr_ready | stg_flush),
      .out_data (msgq_out_data),
      .count    (msgq_count)
  );

  assign axs_pck_wr_valid = msgq_out_valid & ~stg_flush;
  assign axs_pck_wr_data = msgq_out_data[511:0];
  assign axs_pck_wr_cnt = msgq_out_data[514:512];
  assign axs_pck_wr_last = msgq_out_data[515];
  assign axs_pck_wr_len = msgq_out_data[522:516];

  assign stg_unused = msgq_in_ready;
  assign stg_busy = stg_seg_busy | desc_out_valid | awq_out_valid | (bld_state != BLD_IDLE) |
      emt_valid_s1 | msgq_out_valid;

endmodule
