// Stream segmentation. Beats are registered at the port and then go into the
// shared segment stager, keyed on TID, TDEST and TUSER, which cuts them at
// TLAST, 16 beats or ST_FLUSH quiet cycles and gathers TKEEP into side rows,
// so a staged segment goes out as header, side slots and data back to back.
// After a link loss the rest of every packet that was open at the input is
// taken and dropped, so the far side never sees its tail.

module cd_stm_tx (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         stm_flush,
    input  wire         stm_block,
    input  wire [  7:0] cfg_st_flush,
    input  wire [511:0] s_axis_tdata,
    input  wire [ 63:0] s_axis_tkeep,
    input  wire         s_axis_tlast,
    input  wire [  7:0] s_axis_tid,
    input  wire [  7:0] s_axis_tdest,
    input  wire [  7:0] s_axis_tuser,
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    output wire         stm_pck_st_valid,
    output wire [511:0] stm_pck_st_data,
    output wire [  2:0] stm_pck_st_cnt,
    output wire         stm_pck_st_last,
    output wire [  6:0] stm_pck_st_len,
    input  wire         pck_stm_st_ready,
    output wire         tx_busy
);

  `include "cd_msg_defs.vh"

  localparam integer DESC_W = 39;
  localparam integer MSG_W = 512 + 3 + 1 + 7;
  localparam integer MSGQ_DEPTH = 4;
  localparam [3:0] MSGQ_LIMIT = 4'd4;

  localparam [1:0] BLD_IDLE = 2'd0;
  localparam [1:0] BLD_SIDE = 2'd1;
  localparam [1:0] BLD_DATA = 2'd2;

  localparam [1:0] KIND_HDR = 2'd0;
  localparam [1:0] KIND_SIDE = 2'd1;
  localparam [1:0] KIND_DATA = 2'd2;

  // Input register
  reg               tx_in_valid_s1;
  reg  [     511:0] tx_in_tdata_s1;
  reg  [      63:0] tx_in_tkeep_s1;
  reg               tx_in_tlast_s1;
  reg  [       7:0] tx_in_tid_s1;
  reg  [       7:0] tx_in_tdest_s1;
  reg  [       7:0] tx_in_tuser_s1;
  wire              tx_in_free;
  wire              tx_port_drop;
  wire              tx_in_ready;

  // Packet state per TID
  reg  [     255:0] tx_open;
  reg  [     255:0] tx_discard;
  wire              tx_drop_beat;
  wire              tx_take;
  wire              tx_push;

  // Staging
  wire              stg_room;
  wire              stg_seg_busy;

  // Descriptor queue
  wire              desc_in_valid;
  wire [DESC_W-1:0] desc_in_data;
  wire              desc_in_ready;
  wire              desc_out_valid;
  wire [DESC_W-1:0] desc_out_data;
  wire [       2:0] desc_count_unused;

  // Builder
  reg  [       1:0] bld_state;
  reg  [       5:0] bld_start;
  reg  [       3:0] bld_beats;
  reg  [       2:0] bld_slot;
  reg  [       3:0] bld_beat;
  reg               bld_side_beat;
  wire [       5:0] dsc_start;
  wire [       3:0] dsc_beats;
  wire              dsc_side;
  wire              dsc_last;
  wire [      23:0] dsc_key;
  wire [       2:0] dsc_slot;
  wire [       3:0] dsc_nside;
  wire [       6:0] dsc_len;
  wire [       3:0] bld_nside;
  wire              bld_credit;
  wire              bld_start_msg;
  wire              bld_side_issue;
  wire              bld_data_issue;
  reg  [     127:0] bld_hdr;

  // Emission
  reg               emt_valid_s1;
  reg  [       1:0] emt_kind_s1;
  reg  [     127:0] emt_hdr_s1;
  reg  [       2:0] emt_cnt_s1;
  reg               emt_last_s1;
  reg  [       6:0] emt_len_s1;
  wire [     511:0] emt_data_s1;
  wire [     511:0] ram_rd_data;
  wire [     511:0] side_rd_data;
  wire              msgq_in_unused;
  wire              msgq_out_valid;
  wire [ MSG_W-1:0] msgq_out_data;
  wire [       2:0] msgq_count;

  // Input register
  // The port beat is registered before the segment decision because the TID
  // compare and the cut logic behind it do not fit in the cycle after the
  // input delay. Only the valid bit sees the port handshake, and the data
  // loads whenever the register is free.
  assign tx_in_free = ~tx_in_valid_s1 | tx_take;

  // While the register holds the closing beat of a cut packet, its TID's
  // discard bit is about to clear, so the port takes no beat as a drop in that
  // cycle. Otherwise the first beat of that TID's next packet would pass a
  // blocked or flushing port.
  assign tx_port_drop = tx_discard[s_axis_tid] & ~(tx_in_valid_s1 & tx_in_tlast_s1 & tx_drop_beat);
  assign s_axis_tready = lrst_n & tx_in_free & (tx_port_drop | (~stm_flush & ~stm_block));

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_in_valid_s1 <= 1'b0;
      tx_in_tlast_s1 <= 1'b0;
      tx_in_tid_s1   <= 8'd0;
      tx_in_tdest_s1 <= 8'd0;
      tx_in_tuser_s1 <= 8'd0;
    end else if (tx_in_free) begin
      tx_in_valid_s1 <= s_axis_tvalid & s_axis_tready;
      tx_in_tlast_s1 <= s_axis_tlast;
      tx_in_tid_s1   <= s_axis_tid;
      tx_in_tdest_s1 <= s_axis_tdest;
      tx_in_tuser_s1 <= s_axis_tuser;
    end
  end

  always @(posedge lclk) begin
    if (tx_in_free) begin
      tx_in_tdata_s1 <= s_axis_tdata;
      tx_in_tkeep_s1 <= s_axis_tkeep;
    end
  end

  // Registered beat handshake
  // A beat already taken from the port drains even while the port is blocked,
  // so the power handshake can reach idle. The tail of a packet cut by link
  // loss is taken and dropped.
  assign tx_drop_beat = tx_discard[tx_in_tid_s1];
  // A beat still in the register when the link is lost is dropped with the
  // rest of its packet, because the flush only ends once the register is empty.
  assign tx_in_ready = tx_drop_beat | stm_flush | stg_room;
  assign tx_take = tx_in_valid_s1 & tx_in_ready;
  assign tx_push = tx_take & ~tx_drop_beat & ~stm_flush;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_open    <= 256'd0;
      tx_discard <= 256'd0;
    end else if (stm_flush) begin
      tx_open    <= 256'd0;
      tx_discard <= tx_discard | tx_open;
      if (tx_take) begin
        tx_discard[tx_in_tid_s1] <= ~tx_in_tlast_s1;
      end
    end else if (tx_take) begin
      if (tx_drop_beat) begin
        if (tx_in_tlast_s1) begin
          tx_discard[tx_in_tid_s1] <= 1'b0;
        end
      end else begin
        tx_open[tx_in_tid_s1] <= ~tx_in_tlast_s1;
      end
    end
  end

  // Staging RAM and segment cutting
  cd_seg_stage #(
      .KEY_W     (24),
      .SIDE      (1),
      .IDLE_CLOSE(1),
      .DESC_W    (DESC_W)
  ) u_seg (
      .lclk            (lclk),
      .lrst_n          (lrst_n),
      .stg_flush       (stm_flush),
      .stg_idle_limit  (cfg_st_flush),
      .stg_room        (stg_room),
      .stg_push        (tx_push),
      .stg_data        (tx_in_tdata_s1),
      .stg_mask        (tx_in_tkeep_s1),
      .stg_last        (tx_in_tlast_s1),
      .stg_key         ({tx_in_tuser_s1, tx_in_tdest_s1, tx_in_tid_s1}),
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
      .out_ready(bld_start_msg | stm_flush),
      .out_data (desc_out_data),
      .count    (desc_count_unused)
  );

  // Builder
  assign dsc_start = desc_out_data[5:0];
  assign dsc_beats = desc_out_data[9:6];
  assign dsc_side = desc_out_data[10];
  assign dsc_last = desc_out_data[11];
  assign dsc_key = desc_out_data[35:12];
  assign dsc_slot = desc_out_data[38:36];
  assign dsc_nside = dsc_side ? ({1'b0, dsc_beats[3:1]} + 4'd1) : 4'd0;
  assign dsc_len = 7'd1 + {3'd0, dsc_nside} + {1'b0, dsc_beats, 2'b00} + 7'd4;
  assign bld_nside = {1'b0, bld_beats[3:1]} + 4'd1;

  assign bld_credit = ({1'b0, msgq_count} + {3'd0, emt_valid_s1}) < MSGQ_LIMIT;
  assign bld_start_msg = (bld_state == BLD_IDLE) & desc_out_valid & bld_credit & ~stm_flush;
  assign bld_side_issue = (bld_state == BLD_SIDE) & bld_credit & ~stm_flush;
  assign bld_data_issue = (bld_state == BLD_DATA) & bld_credit & ~stm_flush;

  always @(*) begin
    bld_hdr = 128'd0;
    bld_hdr[7:0] = CD_OP_ST;
    bld_hdr[CD_ST_TID_LSB+:8] = dsc_key[7:0];
    bld_hdr[CD_ST_TDEST_LSB+:8] = dsc_key[15:8];
    bld_hdr[CD_ST_TUSER_LSB+:8] = dsc_key[23:16];
    bld_hdr[CD_ST_BEATS_LSB+:4] = dsc_beats;
    bld_hdr[CD_ST_SIDE_BIT] = dsc_side;
    bld_hdr[CD_ST_LAST_BIT] = dsc_last;
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      bld_state     <= BLD_IDLE;
      bld_start     <= 6'd0;
      bld_beats     <= 4'd0;
      bld_slot      <= 3'd0;
      bld_beat      <= 4'd0;
      bld_side_beat <= 1'b0;
    end else if (stm_flush) begin
      bld_state <= BLD_IDLE;
    end else begin
      case (bld_state)
        BLD_IDLE: begin
          if (bld_start_msg) begin
            bld_start     <= dsc_start;
            bld_beats     <= dsc_beats;
            bld_slot      <= dsc_slot;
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
              bld_state <= BLD_IDLE;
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
      emt_valid_s1 <= (bld_start_msg | bld_side_issue | bld_data_issue) & ~stm_flush;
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
      .in_ready (msgq_in_unused),
      .in_data  ({emt_len_s1, emt_last_s1, emt_cnt_s1, emt_data_s1}),
      .out_valid(msgq_out_valid),
      .out_ready(pck_stm_st_ready | stm_flush),
      .out_data (msgq_out_data),
      .count    (msgq_count)
  );

  assign stm_pck_st_valid = msgq_out_valid & ~stm_flush;
  assign stm_pck_st_data = msgq_out_data[511:0];
  assign stm_pck_st_cnt = msgq_out_data[514:512];
  assign stm_pck_st_last = msgq_out_data[515];
  assign stm_pck_st_len = msgq_out_data[522:516];

  assign tx_busy = tx_in_valid_s1 | stg_seg_busy | desc_out_valid | (bld_state != BLD_IDLE) | emt_valid_s1 |
      msgq_out_valid;

endmodule
