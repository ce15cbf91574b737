// B response packing. Responses collect in a four-entry accumulator while
// the previous B slot waits for the packer, and move into the slot register
// as soon as it is free, so a lone response is never held back.

module cd_axm_b (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         axm_flush,
    input  wire [  7:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire [  7:0] m_axi_buser,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire         b_excl_pending,
    input  wire         b_local_valid,
    input  wire [  7:0] b_local_id,
    output wire         b_local_ready,
    output wire         b_take,
    output wire         axm_pck_b_valid,
    output wire [127:0] axm_pck_b_data,
    input  wire         pck_axm_b_ready,
    output wire         b_busy
);

  `include "cd_msg_defs.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_EXOKAY = 2'b01;
  localparam integer RSP_W = 18;

  reg     [RSP_W-1:0] acc_rsp    [0:3];
  reg     [      2:0] acc_count;
  reg                 slot_valid;
  reg     [    127:0] slot_data;
  wire                acc_room;
  wire                acc_move;
  wire                acc_push;
  wire    [RSP_W-1:0] acc_new;
  wire    [      1:0] b_resp;
  reg     [    127:0] acc_slot;
  integer             rsp_index;

  // Intake; a local response goes first
  assign acc_room = (acc_count != 3'd4);
  assign b_resp = (b_excl_pending && m_axi_bresp == RESP_OKAY) ? RESP_EXOKAY : m_axi_bresp;
  assign b_local_ready = axm_flush | acc_room;
  assign m_axi_bready = axm_flush | (acc_room & ~b_local_valid);
  assign b_take = m_axi_bvalid & m_axi_bready;
  assign acc_push = ~axm_flush & acc_room & (b_local_valid | m_axi_bvalid);
  assign acc_new = b_local_valid ? {8'd0, RESP_OKAY, b_local_id} : {m_axi_buser, b_resp, m_axi_bid};
  assign acc_move = (acc_count != 3'd0) & (~slot_valid | pck_axm_b_ready);

  // Slot image of the accumulator
  always @(*) begin
    acc_slot = 128'd0;
    acc_slot[7:0] = CD_OP_B;
    acc_slot[CD_B_NRSP_LSB+:2] = acc_count[1:0] - 2'd1;
    for (rsp_index = 0; rsp_index < 4; rsp_index = rsp_index + 1) begin
      if (rsp_index < acc_count) begin
        acc_slot[CD_B_RSP_LSB+CD_B_RSP_W*rsp_index+:RSP_W] = acc_rsp[rsp_index];
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      acc_count  <= 3'd0;
      slot_valid <= 1'b0;
      slot_data  <= 128'd0;
    end else if (axm_flush) begin
      acc_count  <= 3'd0;
      slot_valid <= 1'b0;
    end else begin
      if (acc_move) begin
        slot_valid <= 1'b1;
        slot_data  <= acc_slot;
        acc_count  <= {2'd0, acc_push};
      end else begin
        if (pck_axm_b_ready) begin
          slot_valid <= 1'b0;
        end
        if (acc_push) begin
          acc_count <= acc_count + 3'd1;
        end
      end
    end
  end

  always @(posedge lclk) begin
    if (acc_push) begin
      if (acc_move) begin
        acc_rsp[0] <= acc_new;
      end else begin
        acc_rsp[acc_count[1:0]] <= acc_new;
      end
    end
  end

  assign axm_pck_b_valid = slot_valid & ~axm_flush;
  assign axm_pck_b_data = slot_data;
  assign b_busy = slot_valid | (acc_count != 3'd0) | b_local_valid;

endmodule
