// Raw flit path in both directions. A flit is offered as a RAW message only
// once its four beats are staged, and leaves on m_flit only once all four
// have arrived. A flit cut by link loss is dropped whole on either side: the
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

  // Transmit staging
  reg  [  1:0] rtx_in_beat;
  reg  [  2:0] rtx_flits;
  reg          rtx_sending;
  reg  [  1:0] rtx_out_beat;
  wire         rtx_take;
  wire         rtx_push;
  wire         rtx_drop;
  wire         rtx_fifo_ready;
  wire         rtx_fifo_valid;
  wire [511:0] rtx_fifo_data;
  wire         rtx_fifo_busy;
  wire         raw_next_ready_unused;
  wire         rtx_flit_in;
  wire         rtx_start;
  wire         rtx_pop;

  // Receive staging
  reg          rrx_in_hdr;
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
  assign rtx_drop = stm_flush & (rtx_in_beat != 2'd0);
  assign s_flit_ready = lrst_n & (rtx_drop | (~stm_flush & ~stm_block & rtx_fifo_ready));
  assign rtx_take = s_flit_valid & s_flit_ready;
  assign rtx_push = rtx_take & ~stm_flush;
  assign rtx_flit_in = rtx_push & (rtx_in_beat == 2'd3);
  assign rtx_start = ~rtx_sending & (rtx_flits != 3'd0) & ~stm_flush;
  assign rtx_pop = rtx_sending & rtx_fifo_valid & pck_stm_raw_ready & ~stm_flush;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rtx_in_beat  <= 2'd0;
      rtx_flits    <= 3'd0;
      rtx_sending  <= 1'b0;
      rtx_out_beat <= 2'd0;
    end else if (stm_flush) begin
      if (rtx_take) begin
        rtx_in_beat <= rtx_in_beat + 2'd1;
      end
      rtx_flits    <= 3'd0;
      rtx_sending  <= 1'b0;
      rtx_out_beat <= 2'd0;
    end else begin
      if (rtx_take) begin
        rtx_in_beat <= rtx_in_beat + 2'd1;
      end
      if (rtx_start && pck_stm_raw_ready) begin
        rtx_sending  <= 1'b1;
        rtx_out_beat <= 2'd0;
      end else if (rtx_pop) begin
        rtx_out_beat <= rtx_out_beat + 2'd1;
        if (rtx_out_beat == 2'd3) begin
          rtx_sending <= 1'b0;
        end
      end
      rtx_flits <= rtx_flits + {2'd0, rtx_flit_in} - {2'd0, rtx_start & pck_stm_raw_ready};
    end
  end

  cd_stm_rawq u_tx_fifo (
      .lclk          (lclk),
      .lrst_n        (lrst_n),
      .rawq_clear    (stm_flush),
      .rawq_in_valid (rtx_push),
      .rawq_in_ready (rtx_fifo_ready),
      .rawq_in_data  (s_flit_data),
      .rawq_out_valid(rtx_fifo_valid),
      .rawq_out_ready(rtx_pop),
      .rawq_out_data (rtx_fifo_data),
      .rawq_busy     (rtx_fifo_busy)
  );

  assign stm_pck_raw_valid = (rtx_start | (rtx_sending & rtx_fifo_valid)) & ~stm_flush;
  assign stm_pck_raw_data = rtx_sending ? rtx_fifo_data : {504'd0, CD_OP_RAW};
  assign stm_pck_raw_cnt = rtx_sending ? 3'd4 : 3'd1;
  assign stm_pck_raw_last = rtx_sending & (rtx_out_beat == 2'd3);
  assign stm_pck_raw_len = CD_RAW_SLOTS[6:0];

  // Receive: whole flits only; a flit cut by link loss is padded and dropped
  assign rrx_data_take = upk_stm_raw_valid & ~rrx_in_hdr & rrx_fifo_ready & rrx_stat_ready &
      ~stm_flush;
  assign stm_upk_raw_ready = stm_flush | rrx_in_hdr | (rrx_fifo_ready & rrx_stat_ready);
  assign rrx_pad = stm_flush & (rrx_in_beat != 2'd0) & rrx_fifo_ready & rrx_stat_ready;
  assign rrx_push = rrx_data_take | rrx_pad;
  assign rrx_flit_done = rrx_push & (rrx_in_beat == 2'd3);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rrx_in_hdr  <= 1'b1;
      rrx_in_beat <= 2'd0;
    end else begin
      if (stm_flush) begin
        rrx_in_hdr <= 1'b1;
      end else if (upk_stm_raw_valid && rrx_in_hdr) begin
        rrx_in_hdr <= 1'b0;
      end else if (rrx_data_take && rrx_in_beat == 2'd3) begin
        rrx_in_hdr <= 1'b1;
      end
      if (rrx_push) begin
        rrx_in_beat <= rrx_in_beat + 2'd1;
      end
    end
  end

  cd_stm_rawq u_rx_fifo (
      .lclk          (lclk),
      .lrst_n        (lrst_n),
      .rawq_clear    (1'b0),
      .rawq_in_valid (rrx_push),
      .rawq_in_ready (rrx_fifo_ready),
      .rawq_in_data  (rrx_pad ? 512'd0 : upk_stm_raw_data),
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

  // Raw flits have no next-message beat yet
  assign stm_pck_raw_next_valid = 1'b0;
  assign stm_pck_raw_next_data = 512'd0;
  assign stm_pck_raw_next_cnt = 3'd0;
  assign stm_pck_raw_next_last = 1'b0;
  assign stm_pck_raw_next_len = 7'd0;
  assign raw_next_ready_unused = pck_stm_raw_next_ready;

  assign stm_pck_raw_busy = (rtx_in_beat != 2'd0) | (rtx_flits != 3'd0) | rtx_sending | rtx_fifo_busy;

  assign raw_busy = (rtx_in_beat != 2'd0) | (rtx_flits != 3'd0) | rtx_sending | rtx_fifo_busy |
      (rrx_in_beat != 2'd0) | ~rrx_in_hdr | rrx_fifo_busy;
  assign raw_clean = (rtx_in_beat == 2'd0) & ~rtx_fifo_busy & (rrx_in_beat == 2'd0);
  assign raw_unused = ^{upk_stm_raw_cnt, upk_stm_raw_first, upk_stm_raw_last};

endmodule
