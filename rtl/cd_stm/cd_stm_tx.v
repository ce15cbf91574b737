// Stream segmentation. Beats are registered at the port and then go into the
// shared segment stager, keyed on TID, TDEST and TUSER, which cuts them at
// TLAST, 16 beats or after ST_FLUSH quiet cycles at the port and gathers TKEEP
// into side rows.
// The shared builder packs a staged segment's header, side slots and data
// densely into beats for the packer.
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
    output wire         stm_pck_st_next_valid,
    output wire [511:0] stm_pck_st_next_data,
    output wire [  2:0] stm_pck_st_next_cnt,
    output wire         stm_pck_st_next_last,
    output wire [  6:0] stm_pck_st_next_len,
    input  wire         pck_stm_st_next_ready,
    output wire         tx_busy
);

  `include "cd_msg_defs.vh"

  localparam integer DESC_W = 39;

  // Input register
  reg               tx_in_valid_s1;
  reg  [     511:0] tx_in_tdata_s1;
  reg  [      63:0] tx_in_tkeep_s1;
  reg               tx_in_tlast_s1;
  reg  [       7:0] tx_in_tid_s1;
  reg  [       7:0] tx_in_tdest_s1;
  reg  [       7:0] tx_in_tuser_s1;
  reg               tx_in_gap_s1;
  wire              tx_in_free;
  wire              tx_port_drop;
  wire              tx_in_ready;

  // Packet state per TID
  reg  [     255:0] tx_open;
  reg  [     255:0] tx_discard;
  wire              tx_drop_beat;
  wire              tx_take;
  wire              tx_push;

  // Quiet time
  reg  [       7:0] tx_quiet_cnt;
  wire [       7:0] tx_quiet_limit;
  wire              tx_quiet_done;
  wire              tx_port_open;
  wire              tx_offer;
  wire              tx_port_take;
  wire              stg_quiet;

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
  wire [       5:0] dsc_start;
  wire [       3:0] dsc_beats;
  wire              dsc_side;
  wire              dsc_last;
  wire [      23:0] dsc_key;
  wire [       2:0] dsc_slot;
  wire [       3:0] dsc_nside;
  wire              bld_msg_ready;
  wire              bld_start_msg;
  wire              bld_data_issue;
  wire [       5:0] bld_data_addr;
  wire              bld_side_issue;
  wire [       3:0] bld_side_addr;
  wire [     511:0] ram_rd_data;
  wire [     511:0] side_rd_data;
  wire              bld_low_unused;
  wire              bld_busy;
  reg  [     127:0] bld_hdr;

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
  assign tx_port_open = tx_port_drop | (~stm_flush & ~stm_block);
  assign s_axis_tready = lrst_n & tx_in_free & tx_port_open;
  assign tx_port_take = s_axis_tvalid & s_axis_tready;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_in_valid_s1 <= 1'b0;
      tx_in_tlast_s1 <= 1'b0;
      tx_in_tid_s1   <= 8'd0;
      tx_in_tdest_s1 <= 8'd0;
      tx_in_tuser_s1 <= 8'd0;
      tx_in_gap_s1   <= 1'b0;
    end else if (tx_in_free) begin
      tx_in_valid_s1 <= tx_port_take;
      tx_in_tlast_s1 <= s_axis_tlast;
      tx_in_tid_s1   <= s_axis_tid;
      tx_in_tdest_s1 <= s_axis_tdest;
      tx_in_tuser_s1 <= s_axis_tuser;
      tx_in_gap_s1   <= tx_quiet_done;
    end
  end

  always @(posedge lclk) begin
    if (tx_in_free) begin
      tx_in_tdata_s1 <= s_axis_tdata;
      tx_in_tkeep_s1 <= s_axis_tkeep;
    end
  end

  // Quiet time
  // The count is kept at the port, not at the stage, because a beat can wait
  // in the input register behind a full stage or descriptor queue. It stops
  // while a beat is offered and restarts when a beat is taken. A beat offered
  // at a blocked or flushing port does not stop it, so an open segment still
  // closes and the unit can reach idle for the power handshake.
  assign tx_quiet_limit = (cfg_st_flush == 8'd0) ? 8'd1 : cfg_st_flush;
  assign tx_quiet_done = tx_quiet_cnt >= tx_quiet_limit;
  assign tx_offer = s_axis_tvalid & tx_port_open;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_quiet_cnt <= 8'd0;
    end else if (stm_flush || tx_port_take) begin
      tx_quiet_cnt <= 8'd0;
    end else if (!tx_offer && !tx_quiet_done) begin
      tx_quiet_cnt <= tx_quiet_cnt + 8'd1;
    end
  end

  // A beat in the register that came after the quiet time still closes the
  // open segment, which may be waiting for room in the descriptor queue
  assign stg_quiet = tx_in_valid_s1 ? tx_in_gap_s1 : tx_quiet_done;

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
      .KEY_W (24),
      .SIDE  (1),
      .DESC_W(DESC_W)
  ) u_seg (
      .lclk            (lclk),
      .lrst_n          (lrst_n),
      .stg_flush       (stm_flush),
      .stg_quiet       (stg_quiet),
      .stg_room        (stg_room),
      .stg_push        (tx_push),
      .stg_data        (tx_in_tdata_s1),
      .stg_mask        (tx_in_tkeep_s1),
      .stg_last        (tx_in_tlast_s1),
      .stg_key         ({tx_in_tuser_s1, tx_in_tdest_s1, tx_in_tid_s1}),
      .stg_gap         (tx_in_gap_s1),
      .stg_desc_valid  (desc_in_valid),
      .stg_desc_data   (desc_in_data),
      .stg_desc_ready  (desc_in_ready),
      .stg_data_rd_en  (bld_data_issue),
      .stg_data_rd_addr(bld_data_addr),
      .stg_data_rd_data(ram_rd_data),
      .stg_side_rd_en  (bld_side_issue),
      .stg_side_rd_addr(bld_side_addr),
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
  assign bld_start_msg = desc_out_valid & bld_msg_ready;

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

  cd_msg_build #(
      .SIDE(1)
  ) u_build (
      .lclk         (lclk),
      .lrst_n       (lrst_n),
      .bld_flush    (stm_flush),
      .msg_valid    (desc_out_valid),
      .msg_ready    (bld_msg_ready),
      .msg_hdr      (bld_hdr),
      .msg_side_cnt (dsc_nside),
      .msg_side_slot(dsc_slot),
      .msg_start    (dsc_start),
      .msg_beats    (dsc_beats),
      .data_rd_en   (bld_data_issue),
      .data_rd_addr (bld_data_addr),
      .data_rd_data (ram_rd_data),
      .side_rd_en   (bld_side_issue),
      .side_rd_addr (bld_side_addr),
      .side_rd_data (side_rd_data),
      .out_valid    (stm_pck_st_valid),
      .out_data     (stm_pck_st_data),
      .out_cnt      (stm_pck_st_cnt),
      .out_last     (stm_pck_st_last),
      .out_len      (stm_pck_st_len),
      .out_ready    (pck_stm_st_ready),
      .next_valid   (stm_pck_st_next_valid),
      .next_data    (stm_pck_st_next_data),
      .next_cnt     (stm_pck_st_next_cnt),
      .next_last    (stm_pck_st_next_last),
      .next_len     (stm_pck_st_next_len),
      .next_ready   (pck_stm_st_next_ready),
      .bld_low      (bld_low_unused),
      .bld_busy     (bld_busy)
  );

  assign tx_busy = tx_in_valid_s1 | stg_seg_busy | desc_out_valid | bld_busy;

endmodule
