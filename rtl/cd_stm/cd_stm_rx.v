// Stream reassembly. ST messages are unpacked beat by beat onto m_axis with
// the TID, TDEST and TUSER of their header and TKEEP from the side slots. We
// keep which TIDs have a packet open at the port, and after a link loss each
// of them is closed with one TKEEP-zero TLAST beat carrying its TDEST.

module cd_stm_rx (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         stm_flush,
    input  wire         upk_stm_st_valid,
    input  wire [511:0] upk_stm_st_data,
    input  wire [  2:0] upk_stm_st_cnt,
    input  wire         upk_stm_st_first,
    input  wire         upk_stm_st_last,
    output wire         stm_upk_st_ready,
    output wire [511:0] m_axis_tdata,
    output wire [ 63:0] m_axis_tkeep,
    output wire         m_axis_tlast,
    output wire [  7:0] m_axis_tid,
    output wire [  7:0] m_axis_tdest,
    output wire [  7:0] m_axis_tuser,
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire         rx_busy,
    output wire         rx_clean,
    output wire         rx_cut
);

  `include "cd_msg_defs.vh"

  localparam integer BEAT_W = 512 + 64 + 1 + 24;

  localparam [1:0] RST_HDR = 2'd0;
  localparam [1:0] RST_SIDE = 2'd1;
  localparam [1:0] RST_DATA = 2'd2;

  localparam integer GROUPS = 16;

  localparam [1:0] CUT_IDLE = 2'd0;
  localparam [1:0] CUT_GROUP = 2'd1;
  localparam [1:0] CUT_PICK = 2'd2;
  localparam [1:0] CUT_PUSH = 2'd3;

  // Message parse
  reg     [       1:0] rst_state;
  reg     [      23:0] rst_key;
  reg     [       3:0] rst_beats;
  reg                  rst_side;
  reg                  rst_last;
  reg     [       3:0] rst_beat;
  reg                  rst_side_beat;
  reg     [      63:0] rst_keep        [0:15];
  wire    [     127:0] rst_hdr;
  wire                 rst_hdr_take;
  wire                 rst_side_take;
  wire                 rst_data_take;
  wire                 rst_tlast;
  integer              keep_index;

  // Open packets per TID
  reg     [     255:0] rx_open;
  wire    [       7:0] rx_dest;
  reg     [       1:0] cut_state;
  reg     [       7:0] cut_tid;
  reg     [GROUPS-1:0] cut_any;
  reg     [      63:0] cut_low;
  reg     [GROUPS-1:0] cut_any_q;
  reg     [      63:0] cut_low_q;
  reg     [       7:0] cut_pick;
  wire                 cut_push;
  integer              group_index;
  integer              bit_index;

  // Output queue
  wire                 oq_in_valid;
  wire                 oq_in_ready;
  wire    [BEAT_W-1:0] oq_in_data;
  wire                 oq_out_valid;
  wire    [BEAT_W-1:0] oq_out_data;
  wire    [      88:0] oq_out_fields;
  wire    [       1:0] oq_count_unused;
  wire                 rx_unused;

  // Header, side and data beats
  assign rst_hdr = upk_stm_st_data[127:0];
  assign rst_hdr_take = upk_stm_st_valid & (rst_state == RST_HDR) & ~stm_flush;
  assign rst_side_take = upk_stm_st_valid & (rst_state == RST_SIDE) & ~stm_flush;
  assign rst_data_take = upk_stm_st_valid & (rst_state == RST_DATA) & oq_in_ready & ~stm_flush &
      (cut_state == CUT_IDLE);
  assign stm_upk_st_ready = stm_flush | (rst_state == RST_HDR) | (rst_state == RST_SIDE) |
      ((rst_state == RST_DATA) & oq_in_ready & (cut_state == CUT_IDLE));
  assign rst_tlast = rst_last & (rst_beat == rst_beats);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rst_state     <= RST_HDR;
      rst_key       <= 24'd0;
      rst_beats     <= 4'd0;
      rst_side      <= 1'b0;
      rst_last      <= 1'b0;
      rst_beat      <= 4'd0;
      rst_side_beat <= 1'b0;
    end else if (stm_flush) begin
      rst_state <= RST_HDR;
    end else begin
      case (rst_state)
        RST_HDR: begin
          if (rst_hdr_take) begin
            rst_key <= {
              rst_hdr[CD_ST_TUSER_LSB+:8], rst_hdr[CD_ST_TDEST_LSB+:8], rst_hdr[CD_ST_TID_LSB+:8]
            };
            rst_beats <= rst_hdr[CD_ST_BEATS_LSB+:4];
            rst_side <= rst_hdr[CD_ST_SIDE_BIT];
            rst_last <= rst_hdr[CD_ST_LAST_BIT];
            rst_beat <= 4'd0;
            rst_side_beat <= 1'b0;
            rst_state <= rst_hdr[CD_ST_SIDE_BIT] ? RST_SIDE : RST_DATA;
          end
        end
        RST_SIDE: begin
          if (rst_side_take) begin
            rst_side_beat <= 1'b1;
            if (rst_side_beat == rst_beats[3]) begin
              rst_state <= RST_DATA;
            end
          end
        end
        RST_DATA: begin
          if (rst_data_take) begin
            rst_beat <= rst_beat + 4'd1;
            if (rst_beat == rst_beats) begin
              rst_state <= RST_HDR;
            end
          end
        end
        default: begin
          rst_state <= RST_HDR;
        end
      endcase
    end
  end

  always @(posedge lclk) begin
    if (rst_side_take) begin
      for (keep_index = 0; keep_index < 8; keep_index = keep_index + 1) begin
        rst_keep[{rst_side_beat, keep_index[2:0]}] <= upk_stm_st_data[64*keep_index+:64];
      end
    end
  end

  // Open packet table
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rx_open <= 256'd0;
    end else if (rst_data_take) begin
      rx_open[rst_key[7:0]] <= ~rst_tlast;
    end else if (cut_push) begin
      rx_open[cut_tid] <= 1'b0;
    end
  end

  // TDEST of the open packet, read back when the packet is cut and again in
  // every cycle its closing beat waits
  cd_ram_1r1w #(
      .DEPTH (256),
      .WIDTH (8),
      .ADDR_W(8)
  ) u_dest_tab (
      .clk    (lclk),
      .wr_en  (rst_data_take),
      .wr_addr(rst_key[7:0]),
      .wr_data(rst_key[15:8]),
      .rd_en  (cut_state == CUT_PICK || cut_state == CUT_PUSH),
      .rd_addr(cut_state == CUT_PUSH ? cut_tid : cut_pick),
      .rd_data(rx_dest)
  );

  // Cut engine: one closing beat per open packet after a link loss. The
  // lowest open TID is found in two registered steps, the lowest TID of each
  // group of 16 and then the lowest group, to keep the 256-bit search short.
  always @(*) begin
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      cut_any[group_index] = |rx_open[16*group_index+:16];
      cut_low[4*group_index+:4] = 4'd0;
      for (bit_index = 15; bit_index >= 0; bit_index = bit_index - 1) begin
        if (rx_open[16*group_index+bit_index]) begin
          cut_low[4*group_index+:4] = bit_index[3:0];
        end
      end
    end
  end

  always @(*) begin
    cut_pick = 8'd0;
    for (group_index = GROUPS - 1; group_index >= 0; group_index = group_index - 1) begin
      if (cut_any_q[group_index]) begin
        cut_pick = {group_index[3:0], cut_low_q[4*group_index+:4]};
      end
    end
  end

  always @(posedge lclk) begin
    if (cut_state == CUT_GROUP) begin
      cut_any_q <= cut_any;
      cut_low_q <= cut_low;
    end
  end

  assign cut_push = (cut_state == CUT_PUSH) & oq_in_ready;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      cut_state <= CUT_IDLE;
      cut_tid   <= 8'd0;
    end else begin
      case (cut_state)
        CUT_IDLE: begin
          if (stm_flush && (|rx_open)) begin
            cut_state <= CUT_GROUP;
          end
        end
        CUT_GROUP: begin
          cut_state <= CUT_PICK;
        end
        CUT_PICK: begin
          cut_tid   <= cut_pick;
          cut_state <= CUT_PUSH;
        end
        CUT_PUSH: begin
          if (oq_in_ready) begin
            cut_state <= CUT_IDLE;
          end
        end
        default: begin
          cut_state <= CUT_IDLE;
        end
      endcase
    end
  end

  // Output queue
  assign oq_in_valid = rst_data_take | cut_push;
  assign oq_in_data = cut_push ? {8'd0, rx_dest, cut_tid, 1'b1, 64'd0, 512'd0} :
      {rst_key, rst_tlast, rst_side ? rst_keep[rst_beat] : {64{1'b1}}, upk_stm_st_data};

  cd_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(2)
  ) u_oq (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (oq_in_valid),
      .in_ready (oq_in_ready),
      .in_data  (oq_in_data),
      .out_valid(oq_out_valid),
      .out_ready(m_axis_tready),
      .out_data (oq_out_data),
      .count    (oq_count_unused)
  );

  // The queue has no reset on its words, so every field but the data is zero
  // while TVALID is low, to leave reset with known control outputs
  assign oq_out_fields = oq_out_data[600:512] & {89{oq_out_valid}};

  assign m_axis_tvalid = oq_out_valid;
  assign m_axis_tdata = oq_out_data[511:0];
  assign m_axis_tkeep = oq_out_fields[63:0];
  assign m_axis_tlast = oq_out_fields[64];
  assign m_axis_tid = oq_out_fields[72:65];
  assign m_axis_tdest = oq_out_fields[80:73];
  assign m_axis_tuser = oq_out_fields[88:81];

  assign rx_cut = cut_push;
  assign rx_busy = (rst_state != RST_HDR) | oq_out_valid | (cut_state != CUT_IDLE) |
      (stm_flush & (|rx_open));
  assign rx_clean = (cut_state == CUT_IDLE) & ~(|rx_open);
  assign rx_unused = ^{upk_stm_st_cnt, upk_stm_st_first, upk_stm_st_last};

endmodule
