// Raw flit path in both directions. A flit is written into the transmit RAM
// beat by beat and offered to the shared message builder once all four beats
// are there, and the builder packs its RAW header and 16 data slots densely
// from that RAM. A flit leaves on m_flit only once all four beats have
// arrived. A flit cut by link loss is dropped whole on either side: the
// sender takes and drops the rest of it, and the receiver pads a partial
// flit and marks it bad so that the output skips it.

module cd_stm_raw (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         stm_flush,
    input  wire         stm_block,
    input  wire [511:0] s_flit_data,
    input  wire         s_flit_valid,
    output wire         s_flit_ready,
    output wire [511:0] m_flit_data,
    output wire         m_flit_last,
    output wire         m_flit_valid,
    input  wire         m_flit_ready,
    output wire         stm_pck_raw_valid,
    output wire [511:0] stm_pck_raw_data,
    output wire [  2:0] stm_pck_raw_cnt,
    output wire         stm_pck_raw_last,
    output wire [  6:0] stm_pck_raw_len,
    input  wire         pck_stm_raw_ready,
    output wire         stm_pck_raw_next_valid,
    output wire [511:0] stm_pck_raw_next_data,
    output wire [  2:0] stm_pck_raw_next_cnt,
    output wire         stm_pck_raw_next_last,
    output wire [  6:0] stm_pck_raw_next_len,
    input  wire         pck_stm_raw_next_ready,
    output wire         stm_pck_raw_busy,
    input  wire         upk_stm_raw_valid,
    input  wire [511:0] upk_stm_raw_data,
    input  wire [  2:0] upk_stm_raw_cnt,
    input  wire         upk_stm_raw_first,
    input  wire         upk_stm_raw_last,
    output wire         stm_upk_raw_ready,
    output wire         raw_busy,
    output wire         raw_clean
);

  `include "cd_msg_defs.vh"

  localparam integer FLITS = 4;
  localparam [2:0] FLITS_FULL = FLITS[2:0];
  localparam [3:0] RAW_LAST_BEAT = 4'd3;

  // Transmit staging
  reg  [  1:0] rtx_in_beat;
  reg  [  1:0] rtx_wr_flit;
  reg  [  1:0] rtx_rd_flit;
  reg  [  2:0] rtx_flits;
  reg  [  2:0] rtx_held;
  wire         rtx_room;
  wire         rtx_take;
  wire         rtx_push;
  wire         rtx_drop;
  wire         rtx_flit_in;
  wire         rtx_claim;
  wire         rtx_free;

  // Builder
  wire         bld_msg_valid;
  wire         bld_msg_ready;
  wire         bld_start_msg;
  wire [  5:0] bld_msg_start;
  wire         bld_data_rd_en;
  wire [  5:0] bld_data_rd_addr;
  wire [511:0] bld_data_rd_data;
  wire         bld_side_rd_en_unused;
  wire [  3:0] bld_side_rd_addr_unused;
  wire         bld_low_unused;
  wire         bld_busy;

  // Receive staging
  reg  [  1:0] rrx_in_beat;
  reg  [  1:0] rrx_out_beat;
  wire         rrx_data_take;
  wire         rrx_pad;
  wire         rrx_push;
  wire         rrx_fifo_ready;
  wire         rrx_fifo_valid;
  wire [511:0] rrx_fifo_data;
  wire         rrx_fifo_busy;
  wire         rrx_flit_done;
  wire         rrx_stat_ready;
  wire         rrx_stat_valid;
  wire         rrx_stat_bad;
  wire [  1:0] rrx_stat_count_unused;
  wire         rrx_pop;
  wire         raw_unused;

  // Transmit: a partial flit at a link loss is taken and dropped
  // A flit claims its quarter of the RAM with its first beat. The quarter is
  // freed in the cycle the builder reads the last beat, because a new beat
  // can only be written there from the next cycle on.
  assign rtx_drop = stm_flush & (rtx_in_beat != 2'd0);
  assign rtx_room = (rtx_in_beat != 2'd0) | (rtx_held != FLITS_FULL);
  assign s_flit_ready = lrst_n & (rtx_drop | (~stm_flush & ~stm_block & rtx_room));
  assign rtx_take = s_flit_valid & s_flit_ready;
  assign rtx_push = rtx_take & ~stm_flush;
  assign rtx_flit_in = rtx_push & (rtx_in_beat == 2'd3);
  assign rtx_claim = rtx_push & (rtx_in_beat == 2'd0);
  assign rtx_free = bld_data_rd_en & (bld_data_rd_addr[1:0] == 2'd3);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rtx_in_beat <= 2'd0;
      rtx_wr_flit <= 2'd0;
      rtx_rd_flit <= 2'd0;
      rtx_flits   <= 3'd0;
      rtx_held    <= 3'd0;
    end else if (stm_flush) begin
      if (rtx_take) begin
        rtx_in_beat <= rtx_in_beat + 2'd1;
      end
      rtx_wr_flit <= 2'd0;
      rtx_rd_flit <= 2'd0;
      rtx_flits   <= 3'd0;
      rtx_held    <= 3'd0;
    end else begin
      if (rtx_take) begin
        rtx_in_beat <= rtx_in_beat + 2'd1;
      end
      if (rtx_flit_in) begin
        rtx_wr_flit <= rtx_wr_flit + 2'd1;
      end
      if (bld_start_msg) begin
        rtx_rd_flit <= rtx_rd_flit + 2'd1;
      end
      rtx_flits <= rtx_flits + {2'd0, rtx_flit_in} - {2'd0, bld_start_msg};
      rtx_held  <= rtx_held + {2'd0, rtx_claim} - {2'd0, rtx_free};
    end
  end

  cd_ram_1r1w #(
      .DEPTH (16),
      .WIDTH (512),
      .ADDR_W(4)
  ) u_tx_ram (
      .clk    (lclk),
      .wr_en  (rtx_push),
      .wr_addr({rtx_wr_flit, rtx_in_beat}),
      .wr_data(s_flit_data),
      .rd_en  (bld_data_rd_en),
      .rd_addr(bld_data_rd_addr[3:0]),
      .rd_data(bld_data_rd_data)
  );

  // Builder: header slot, then four data beats from the flit's quarter
  assign bld_msg_valid = (rtx_flits != 3'd0) & ~stm_flush;
  assign bld_start_msg = bld_msg_valid & bld_msg_ready;
  assign bld_msg_start = {2'd0, rtx_rd_flit, 2'd0};

  cd_msg_build #(
      .SIDE(0)
  ) u_build (
      .lclk         (lclk),
      .lrst_n       (lrst_n),
      .bld_flush    (stm_flush),
      .msg_valid    (bld_msg_valid),
      .msg_ready    (bld_msg_ready),
      .msg_hdr      ({120'd0, CD_OP_RAW}),
      .msg_side_cnt (4'd0),
      .msg_side_slot(3'd0),
      .msg_start    (bld_msg_start),
      .msg_beats    (RAW_LAST_BEAT),
      .data_rd_en   (bld_data_rd_en),
      .data_rd_addr (bld_data_rd_addr),
      .data_rd_data (bld_data_rd_data),
      .side_rd_en   (bld_side_rd_en_unused),
      .side_rd_addr (bld_side_rd_addr_unused),
      .side_rd_data (512'd0),
      .out_valid    (stm_pck_raw_valid),
      .out_data     (stm_pck_raw_data),
      .out_cnt      (stm_pck_raw_cnt),
      .out_last     (stm_pck_raw_last),
      .out_len      (stm_pck_raw_len),
      .out_ready    (pck_stm_raw_ready),
      .next_valid   (stm_pck_raw_next_valid),
      .next_data    (stm_pck_raw_next_data),
      .next_cnt     (stm_pck_raw_next_cnt),
      .next_last    (stm_pck_raw_next_last),
      .next_len     (stm_pck_raw_next_len),
      .next_ready   (pck_stm_raw_next_ready),
      .bld_low      (bld_low_unused),
      .bld_busy     (bld_busy)
  );

  // Receive: whole flits only; a flit cut by link loss is padded and dropped
  // cd_upk keeps the RAW header, which holds nothing beyond its opcode, and
  // sends the flit as four beats of four data slots. Pad beats are written
  // with whatever the port holds, because a flit marked bad never reaches
  // m_flit.
  assign rrx_data_take = upk_stm_raw_valid & rrx_fifo_ready & rrx_stat_ready & ~stm_flush;
  assign stm_upk_raw_ready = stm_flush | (rrx_fifo_ready & rrx_stat_ready);
  assign rrx_pad = stm_flush & (rrx_in_beat != 2'd0) & rrx_fifo_ready & rrx_stat_ready;
  assign rrx_push = rrx_data_take | rrx_pad;
  assign rrx_flit_done = rrx_push & (rrx_in_beat == 2'd3);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rrx_in_beat <= 2'd0;
    end else if (rrx_push) begin
      rrx_in_beat <= rrx_in_beat + 2'd1;
    end
  end

  cd_stm_rawq u_rx_fifo (
      .lclk          (lclk),
      .lrst_n        (lrst_n),
      .rawq_clear    (1'b0),
      .rawq_in_valid (rrx_push),
      .rawq_in_ready (rrx_fifo_ready),
      .rawq_in_data  (upk_stm_raw_data),
      .rawq_out_valid(rrx_fifo_valid),
      .rawq_out_ready(rrx_pop),
      .rawq_out_data (rrx_fifo_data),
      .rawq_busy     (rrx_fifo_busy)
  );

  cd_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_rx_stat (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (rrx_flit_done),
      .in_ready (rrx_stat_ready),
      .in_data  (rrx_pad),
      .out_valid(rrx_stat_valid),
      .out_ready(rrx_pop & (rrx_out_beat == 2'd3)),
      .out_data (rrx_stat_bad),
      .count    (rrx_stat_count_unused)
  );

  assign rrx_pop = rrx_stat_valid & rrx_fifo_valid & (rrx_stat_bad | m_flit_ready);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rrx_out_beat <= 2'd0;
    end else if (rrx_pop) begin
      rrx_out_beat <= rrx_out_beat + 2'd1;
    end
  end

  assign m_flit_valid = rrx_stat_valid & rrx_fifo_valid & ~rrx_stat_bad;
  assign m_flit_data = rrx_fifo_data;
  assign m_flit_last = (rrx_out_beat == 2'd3);

  // Busy from the first beat taken until the builder has handed on the last
  assign stm_pck_raw_busy = (rtx_in_beat != 2'd0) | (rtx_flits != 3'd0) | bld_busy;

  assign raw_busy = stm_pck_raw_busy | (rrx_in_beat != 2'd0) | rrx_fifo_busy;
  assign raw_clean = (rtx_in_beat == 2'd0) & (rtx_held == 3'd0) & ~bld_busy &
      (rrx_in_beat == 2'd0);
  assign raw_unused = ^{upk_stm_raw_cnt, upk_stm_raw_first, upk_stm_raw_last,
                        bld_data_rd_addr[5:4]};

endmodule
