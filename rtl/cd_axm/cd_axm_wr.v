// AW and W issue on the manager port. The AW goes out as soon as the AW
// message header arrives, and each data beat becomes one W beat with its
// strobes from the side slots. An exclusive write is decided by the monitor
// once no other write is outstanding. A failed one is never issued, its data
// is dropped and a local OKAY is queued. On link loss an open burst is
// finished with zero-strobe beats.

module cd_axm_wr (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         axm_flush,
    input  wire         cfg_xmon_en,
    input  wire         upk_axm_wr_valid,
    input  wire [511:0] upk_axm_wr_data,
    input  wire [  2:0] upk_axm_wr_cnt,
    input  wire         upk_axm_wr_first,
    input  wire         upk_axm_wr_last,
    output wire         axm_upk_wr_ready,
    output wire [  7:0] m_axi_awid,
    output wire [ 47:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire [  3:0] m_axi_awqos,
    output wire [  3:0] m_axi_awregion,
    output wire [  7:0] m_axi_awuser,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [511:0] m_axi_wdata,
    output wire [ 63:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire [  7:0] m_axi_wuser,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire         wr_b_take,
    input  wire         xm_wr_pass,
    output wire         wr_touch,
    output wire         wr_excl_pending,
    output wire         wr_local_b_valid,
    output wire [  7:0] wr_local_b_id,
    input  wire         wr_local_b_ready,
    output wire         wr_busy
);

  `include "cd_msg_defs.vh"

  localparam integer AW_W = 93;
  localparam integer W_W = 512 + 64 + 1 + 8;

  localparam [1:0] WST_HDR = 2'd0;
  localparam [1:0] WST_SIDE = 2'd1;
  localparam [1:0] WST_DATA = 2'd2;

  // Message parse
  reg     [     1:0] wst_state;
  reg     [     3:0] wst_beats;
  reg                wst_side;
  reg                wst_last;
  reg     [     7:0] wst_user;
  reg     [     3:0] wst_beat;
  reg                wst_side_beat;
  reg                wst_drop;
  reg     [    63:0] wst_strb         [0:15];
  wire    [   127:0] wst_hdr;
  wire               wst_is_aw;
  wire               wst_excl;
  wire               wst_hdr_ok;
  wire               wst_hdr_take;
  wire               wst_side_take;
  wire               wst_data_take;
  wire    [     3:0] wst_hdr_beats;
  wire               wst_hdr_side;
  wire               wst_hdr_last;
  wire    [     7:0] wst_hdr_user;
  wire               wst_excl_pass;
  integer            strb_index;

  // Burst and outstanding writes
  reg                wr_burst_open;
  reg     [     7:0] wr_burst_left;
  reg     [     8:0] wr_outstanding;
  reg                wr_excl_q;
  reg                wr_local_q;
  reg     [     7:0] wr_local_id_q;
  wire               wr_aw_push;
  wire               wr_w_push;
  wire               wr_fill;
  wire    [AW_W-1:0] awq_in_data;
  wire               awq_in_ready;
  wire               awq_out_valid;
  wire    [AW_W-1:0] awq_out_data;
  wire    [AW_W-1:0] awq_out_fields;
  wire    [     1:0] awq_count_unused;
  wire    [ W_W-1:0] wq_in_data;
  wire               wq_in_ready;
  wire               wq_out_valid;
  wire    [ W_W-1:0] wq_out_data;
  wire    [    72:0] wq_out_fields;
  wire    [     1:0] wq_count_unused;
  wire    [    63:0] w_strb;
  wire               w_last;
  wire               wr_unused;

  // Header decode
  assign wst_hdr = upk_axm_wr_data[127:0];
  assign wst_is_aw = (wst_hdr[7:0] == CD_OP_AW);
  assign wst_excl = wst_is_aw & cfg_xmon_en & wst_hdr[CD_AX_LOCK_BIT];
  assign wst_hdr_beats = wst_is_aw ? wst_hdr[CD_AW_BEATS_LSB+:4] : wst_hdr[CD_WC_BEATS_LSB+:4];
  assign wst_hdr_side = wst_is_aw ? wst_hdr[CD_AW_SIDE_BIT] : wst_hdr[CD_WC_SIDE_BIT];
  assign wst_hdr_last = wst_is_aw ? wst_hdr[CD_AW_LAST_BIT] : wst_hdr[CD_WC_LAST_BIT];
  assign wst_hdr_user = wst_is_aw ? wst_hdr[CD_AW_WUSER_LSB+:8] : wst_hdr[CD_WC_WUSER_LSB+:8];
  assign wst_excl_pass = wst_excl & xm_wr_pass;

  // A new AW waits for room, for an exclusive B still due, and an exclusive
  // one also for every earlier write to finish
  assign wst_hdr_ok = ~wst_is_aw |
      (awq_in_ready & ~wr_excl_q & ~wr_local_q &
       (~wst_excl | (wr_outstanding == 9'd0)));
  assign wst_hdr_take = upk_axm_wr_valid & (wst_state == WST_HDR) & wst_hdr_ok & ~axm_flush;
  assign wst_side_take = upk_axm_wr_valid & (wst_state == WST_SIDE) & ~axm_flush;
  assign wst_data_take = upk_axm_wr_valid & (wst_state == WST_DATA) & (wst_drop | wq_in_ready) &
      ~axm_flush;
  assign axm_upk_wr_ready = axm_flush | ((wst_state == WST_HDR) & wst_hdr_ok) |
      (wst_state == WST_SIDE) | ((wst_state == WST_DATA) & (wst_drop | wq_in_ready));

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wst_state     <= WST_HDR;
      wst_beats     <= 4'd0;
      wst_side      <= 1'b0;
      wst_last      <= 1'b0;
      wst_user      <= 8'd0;
      wst_beat      <= 4'd0;
      wst_side_beat <= 1'b0;
      wst_drop      <= 1'b0;
    end else if (axm_flush) begin
      wst_state <= WST_HDR;
      wst_drop  <= 1'b0;
    end else begin
      case (wst_state)
        WST_HDR: begin
          if (wst_hdr_take) begin
            wst_beats     <= wst_hdr_beats;
            wst_side      <= wst_hdr_side;
            wst_last      <= wst_hdr_last;
            wst_user      <= wst_hdr_user;
            wst_beat      <= 4'd0;
            wst_side_beat <= 1'b0;
            wst_state     <= wst_hdr_side ? WST_SIDE : WST_DATA;
            if (wst_is_aw) begin
              wst_drop <= wst_excl & ~wst_excl_pass;
            end
          end
        end
        WST_SIDE: begin
          if (wst_side_take) begin
            wst_side_beat <= 1'b1;
            if (wst_side_beat == wst_beats[3]) begin
              wst_state <= WST_DATA;
            end
          end
        end
        WST_DATA: begin
          if (wst_data_take) begin
            wst_beat <= wst_beat + 4'd1;
            if (wst_beat == wst_beats) begin
              wst_state <= WST_HDR;
            end
          end
        end
        default: begin
          wst_state <= WST_HDR;
        end
      endcase
    end
  end

  // Side slots, eight strobe masks per beat
  always @(posedge lclk) begin
    if (wst_side_take) begin
      for (strb_index = 0; strb_index < 8; strb_index = strb_index + 1) begin
        wst_strb[{wst_side_beat, strb_index[2:0]}] <= upk_axm_wr_data[64*strb_index+:64];
      end
    end
  end

  // AW queue
  assign wr_aw_push = wst_hdr_take & wst_is_aw & (~wst_excl | wst_excl_pass);
  assign awq_in_data = {
    wst_hdr[CD_AX_USER_LSB+:8],
    wst_hdr[CD_AX_REGION_LSB+:4],
    wst_hdr[CD_AX_QOS_LSB+:4],
    wst_hdr[CD_AX_PROT_LSB+:3],
    wst_hdr[CD_AX_CACHE_LSB+:4],
    wst_hdr[CD_AX_LOCK_BIT] & ~wst_excl,
    wst_hdr[CD_AX_BURST_LSB+:2],
    wst_hdr[CD_AX_SIZE_LSB+:3],
    wst_hdr[CD_AX_LEN_LSB+:8],
    wst_hdr[CD_AX_ADDR_LSB+:48],
    wst_hdr[CD_AX_ID_LSB+:8]
  };

  cd_fifo #(
      .WIDTH(AW_W),
      .DEPTH(2)
  ) u_awq (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (wr_aw_push),
      .in_ready (awq_in_ready),
      .in_data  (awq_in_data),
      .out_valid(awq_out_valid),
      .out_ready(m_axi_awready),
      .out_data (awq_out_data),
      .count    (awq_count_unused)
  );

  // The queues have no reset on their words, so every field but the data is
  // zero while the valid is low, to leave reset with known control outputs
  assign awq_out_fields = awq_out_data & {AW_W{awq_out_valid}};

  assign m_axi_awvalid = awq_out_valid;
  assign m_axi_awid = awq_out_fields[7:0];
  assign m_axi_awaddr = awq_out_fields[55:8];
  assign m_axi_awlen = awq_out_fields[63:56];
  assign m_axi_awsize = awq_out_fields[66:64];
  assign m_axi_awburst = awq_out_fields[68:67];
  assign m_axi_awlock = awq_out_fields[69];
  assign m_axi_awcache = awq_out_fields[73:70];
  assign m_axi_awprot = awq_out_fields[76:74];
  assign m_axi_awqos = awq_out_fields[80:77];
  assign m_axi_awregion = awq_out_fields[84:81];
  assign m_axi_awuser = awq_out_fields[92:85];

  // W queue; on link loss the open burst is filled with zero-strobe beats
  assign wr_fill = axm_flush & wr_burst_open & wq_in_ready;
  assign wr_w_push = (wst_data_take & ~wst_drop) | wr_fill;
  assign w_strb = wst_side ? wst_strb[wst_beat] : {64{1'b1}};
  assign w_last = wr_fill ? (wr_burst_left == 8'd0) : (wst_last & (wst_beat == wst_beats));
  assign wq_in_data = wr_fill ? {8'd0, w_last, 64'd0, 512'd0} :
      {wst_user, w_last, w_strb, upk_axm_wr_data};

  cd_fifo #(
      .WIDTH(W_W),
      .DEPTH(2)
  ) u_wq (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (wr_w_push),
      .in_ready (wq_in_ready),
      .in_data  (wq_in_data),
      .out_valid(wq_out_valid),
      .out_ready(m_axi_wready),
      .out_data (wq_out_data),
      .count    (wq_count_unused)
  );

  assign wq_out_fields = wq_out_data[584:512] & {73{wq_out_valid}};

  assign m_axi_wvalid = wq_out_valid;
  assign m_axi_wdata  = wq_out_data[511:0];
  assign m_axi_wstrb  = wq_out_fields[63:0];
  assign m_axi_wlast  = wq_out_fields[64];
  assign m_axi_wuser  = wq_out_fields[72:65];

  // Burst, outstanding and exclusive state
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wr_burst_open  <= 1'b0;
      wr_burst_left  <= 8'd0;
      wr_outstanding <= 9'd0;
      wr_excl_q      <= 1'b0;
      wr_local_q     <= 1'b0;
      wr_local_id_q  <= 8'd0;
    end else begin
      if (wr_aw_push) begin
        wr_burst_open <= 1'b1;
        wr_burst_left <= wst_hdr[CD_AX_LEN_LSB+:8];
      end else if (wr_w_push) begin
        wr_burst_left <= wr_burst_left - 8'd1;
        if (w_last) begin
          wr_burst_open <= 1'b0;
        end
      end
      if (wr_aw_push && !wr_b_take) begin
        wr_outstanding <= wr_outstanding + 9'd1;
      end else if (!wr_aw_push && wr_b_take) begin
        wr_outstanding <= wr_outstanding - 9'd1;
      end
      if (wr_aw_push && wst_excl) begin
        wr_excl_q <= 1'b1;
      end else if (wr_b_take) begin
        wr_excl_q <= 1'b0;
      end
      if (wst_hdr_take && wst_excl && !wst_excl_pass) begin
        wr_local_q    <= 1'b1;
        wr_local_id_q <= wst_hdr[CD_AX_ID_LSB+:8];
      end else if (wr_local_b_ready) begin
        wr_local_q <= 1'b0;
      end
    end
  end

  assign wr_touch = wr_aw_push;
  assign wr_excl_pending = wr_excl_q;
  assign wr_local_b_valid = wr_local_q;
  assign wr_local_b_id = wr_local_id_q;
  assign wr_busy = wr_burst_open | (wr_outstanding != 9'd0) | awq_out_valid | wq_out_valid |
      wr_local_q | (wst_state != WST_HDR);
  assign wr_unused = ^{upk_axm_wr_cnt, upk_axm_wr_first, upk_axm_wr_last};

endmodule
