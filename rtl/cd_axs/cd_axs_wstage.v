// Write data staging and AW/WC message builder. W beats go into the shared
// segment stager, keyed on WUSER, which cuts them at WLAST or 16 beats and
// gathers the strobes into side rows. Once a segment (and, for the first
// segment of a burst, its AW) is complete, the shared builder packs header,
// side slots and data densely into beats for the packer.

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
    output wire         axs_pck_wr_next_valid,
    output wire [511:0] axs_pck_wr_next_data,
    output wire [  2:0] axs_pck_wr_next_cnt,
    output wire         axs_pck_wr_next_last,
    output wire [  6:0] axs_pck_wr_next_len,
    input  wire         pck_axs_wr_next_ready,
    output wire         stg_busy
);

  `include "cd_msg_defs.vh"

  localparam integer AWHDR_W = 101;
  localparam integer DESC_W = 23;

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
  reg                bld_in_burst;
  wire [        5:0] dsc_start;
  wire [        3:0] dsc_beats;
  wire               dsc_side;
  wire               dsc_last;
  wire [        7:0] dsc_user;
  wire [        2:0] dsc_slot;
  wire [        3:0] dsc_nside;
  wire               bld_msg_valid;
  wire               bld_msg_ready;
  wire               bld_data_issue;
  wire [        5:0] bld_data_addr;
  wire               bld_side_issue;
  wire [        3:0] bld_side_addr;
  wire [      511:0] ram_rd_data;
  wire [      511:0] side_rd_data;
  wire               bld_low_unused;
  wire               bld_busy;
  reg  [      127:0] bld_hdr;

  // Staging RAM and segment cutting
  cd_seg_stage #(
      .KEY_W (8),
      .SIDE  (1),
      .DESC_W(DESC_W)
  ) u_seg (
      .lclk            (lclk),
      .lrst_n          (lrst_n),
      .stg_flush       (stg_flush),
      .stg_quiet       (1'b0),
      .stg_room        (stg_w_room),
      .stg_push        (stg_w_push),
      .stg_data        (stg_w_data),
      .stg_mask        (stg_w_strb),
      .stg_last        (stg_w_last),
      .stg_key         (stg_w_user),
      .stg_gap         (1'b0),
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

  assign bld_msg_valid = desc_out_valid & (bld_in_burst | awq_out_valid);
  assign desc_pop = bld_msg_valid & bld_msg_ready;
  assign awq_pop = desc_pop & ~bld_in_burst;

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

  // A segment that does not end its burst makes the next one a WC
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      bld_in_burst <= 1'b0;
    end else if (stg_flush) begin
      bld_in_burst <= 1'b0;
    end else if (desc_pop) begin
      bld_in_burst <= ~dsc_last;
    end
  end

  cd_msg_build #(
      .SIDE(1)
  ) u_build (
      .lclk         (lclk),
      .lrst_n       (lrst_n),
      .bld_flush    (stg_flush),
      .msg_valid    (bld_msg_valid),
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
      .out_valid    (axs_pck_wr_valid),
      .out_data     (axs_pck_wr_data),
      .out_cnt      (axs_pck_wr_cnt),
      .out_last     (axs_pck_wr_last),
      .out_len      (axs_pck_wr_len),
      .out_ready    (pck_axs_wr_ready),
      .next_valid   (axs_pck_wr_next_valid),
      .next_data    (axs_pck_wr_next_data),
      .next_cnt     (axs_pck_wr_next_cnt),
      .next_last    (axs_pck_wr_next_last),
      .next_len     (axs_pck_wr_next_len),
      .next_ready   (pck_axs_wr_next_ready),
      .bld_low      (bld_low_unused),
      .bld_busy     (bld_busy)
  );

  assign stg_busy = stg_seg_busy | desc_out_valid | awq_out_valid | bld_busy;

endmodule
