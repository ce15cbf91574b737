// B queue: up to 64 write responses. The B slots accepted from one beat are
// packed into one entry of a 64-entry RAM, and the head entry is handed out
// one response per handshake, slot by slot.

module cd_upk_bq (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         bq_init,
    input  wire [  3:0] bq_in_valid,
    input  wire [327:0] bq_in_data,
    output wire         bq_out_valid,
    output wire [  7:0] bq_out_id,
    output wire [  1:0] bq_out_resp,
    output wire [  7:0] bq_out_user,
    input  wire         bq_out_ready,
    output reg          bq_err,
    output wire         bq_idle
);

  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"
  `include "cd_upk_defs.vh"

  localparam integer SLOTS = CD_SLOTS_PER_BEAT;
  localparam integer PTR_W = UPK_BQ_PTR_W;
  localparam integer CNT_W = UPK_BQ_CNT_W;
  localparam integer SLOT_W = UPK_BQ_SLOT_W;
  localparam integer ENTRY_W = SLOTS * SLOT_W + 2;
  localparam [CNT_W-1:0] QUEUE_MAX = CD_B_QUEUE[CNT_W-1:0];

  // Stored fields, relative to slot bit 8
  localparam integer RSP_LSB = CD_B_RSP_LSB - CD_B_NRSP_LSB;
  localparam integer RSP_USED_W = CD_BRSP_USER_LSB + CD_AXI_USER_W;

  integer             i;
  integer             k;

  reg     [PTR_W-1:0] bq_wr_ptr_q;
  reg     [PTR_W-1:0] bq_rd_ptr_q;
  reg     [CNT_W-1:0] bq_unread_q;
  reg     [CNT_W-1:0] bq_rsp_cnt_q;
  reg                 bq_head_valid_q;
  reg     [      1:0] bq_head_slot_q;
  reg     [      1:0] bq_head_idx_q;

  // Accept slots in order while the responses fit. Once one slot is refused,
  // so is every later one of the beat, and the sum is a plain prefix sum.
  reg     [SLOTS-1:0] accept;
  reg     [CNT_W-1:0] need;
  reg     [CNT_W-1:0] rsp_sum;
  reg                 overflow;
  reg     [      2:0] slots_in;

  always @(*) begin
    need     = bq_rsp_cnt_q;
    rsp_sum  = {CNT_W{1'b0}};
    overflow = 1'b0;
    slots_in = 3'd0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (bq_in_valid[i]) begin
        need = need + {{(CNT_W - 2) {1'b0}}, bq_in_data[i*SLOT_W+:2]} + 1'b1;
      end
      accept[i] = bq_in_valid[i] && (need <= QUEUE_MAX);
      if (bq_in_valid[i] && !accept[i]) begin
        overflow = 1'b1;
      end
      if (accept[i]) begin
        rsp_sum  = need - bq_rsp_cnt_q;
        slots_in = slots_in + 3'd1;
      end
    end
  end

  // Pack the accepted slots to the front of the entry
  reg [ENTRY_W-1:0] wr_entry;
  reg [        2:0] pos;

  always @(*) begin
    wr_entry = {ENTRY_W{1'b0}};
    pos = 3'd0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (accept[i] && pos == k[2:0]) begin
          wr_entry[k*SLOT_W+:SLOT_W] = bq_in_data[i*SLOT_W+:SLOT_W];
        end
      end
      if (accept[i]) begin
        pos = pos + 3'd1;
      end
    end
    wr_entry[ENTRY_W-1-:2] = slots_in[1:0] - 2'd1;
  end

  wire wr_en = (slots_in != 3'd0);

  // Head entry: read when the queue holds one and the head is free or finishing
  wire [ENTRY_W-1:0] head;
  wire [SLOT_W-1:0] head_slot = head[bq_head_slot_q*SLOT_W+:SLOT_W];
  wire handshake = bq_head_valid_q && bq_out_ready;
  wire slot_done = handshake && (bq_head_idx_q == head_slot[1:0]);
  wire head_done = slot_done && (bq_head_slot_q == head[ENTRY_W-1-:2]);
  wire rd_en = (bq_unread_q != {CNT_W{1'b0}}) && (!bq_head_valid_q || head_done);

  // The RAM keeps read data for one cycle only, so a head still in use is read
  // again. Its word is not overwritten before it is done, because every entry
  // holds at least one of the counted responses.
  wire head_hold = bq_head_valid_q && !head_done;

  cd_ram_1r1w #(
      .DEPTH (CD_B_QUEUE),
      .WIDTH (ENTRY_W),
      .ADDR_W(PTR_W)
  ) u_ram (
      .clk    (lclk),
      .wr_en  (wr_en),
      .wr_addr(bq_wr_ptr_q),
      .wr_data(wr_entry),
      .rd_en  (rd_en || head_hold),
      .rd_addr(head_hold ? bq_rd_ptr_q - 1'b1 : bq_rd_ptr_q),
      .rd_data(head)
  );

  wire [RSP_USED_W-1:0] rsp = head_slot[RSP_LSB+bq_head_idx_q*CD_B_RSP_W+:RSP_USED_W];

  assign bq_out_valid = bq_head_valid_q;
  assign bq_out_id    = rsp[CD_BRSP_ID_LSB+:CD_AXI_ID_W];
  assign bq_out_resp  = rsp[CD_BRSP_RESP_LSB+:2];
  assign bq_out_user  = rsp[CD_BRSP_USER_LSB+:CD_AXI_USER_W];

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      bq_wr_ptr_q     <= {PTR_W{1'b0}};
      bq_rd_ptr_q     <= {PTR_W{1'b0}};
      bq_unread_q     <= {CNT_W{1'b0}};
      bq_rsp_cnt_q    <= {CNT_W{1'b0}};
      bq_head_valid_q <= 1'b0;
      bq_head_slot_q  <= 2'd0;
      bq_head_idx_q   <= 2'd0;
      bq_err          <= 1'b0;
    end else if (bq_init) begin
      bq_wr_ptr_q     <= {PTR_W{1'b0}};
      bq_rd_ptr_q     <= {PTR_W{1'b0}};
      bq_unread_q     <= {CNT_W{1'b0}};
      bq_rsp_cnt_q    <= {CNT_W{1'b0}};
      bq_head_valid_q <= 1'b0;
      bq_head_slot_q  <= 2'd0;
      bq_head_idx_q   <= 2'd0;
      bq_err          <= 1'b0;
    end else begin
      if (wr_en) begin
        bq_wr_ptr_q <= bq_wr_ptr_q + 1'b1;
      end
      bq_unread_q  <= bq_unread_q + {{(CNT_W - 1) {1'b0}}, wr_en} - {{(CNT_W - 1) {1'b0}}, rd_en};
      bq_rsp_cnt_q <= bq_rsp_cnt_q + rsp_sum - {{(CNT_W - 1) {1'b0}}, handshake};
      if (rd_en) begin
        bq_rd_ptr_q     <= bq_rd_ptr_q + 1'b1;
        bq_head_valid_q <= 1'b1;
        bq_head_slot_q  <= 2'd0;
        bq_head_idx_q   <= 2'd0;
      end else if (head_done) begin
        bq_head_valid_q <= 1'b0;
      end else if (slot_done) begin
        bq_head_slot_q <= bq_head_slot_q + 2'd1;
        bq_head_idx_q  <= 2'd0;
      end else if (handshake) begin
        bq_head_idx_q <= bq_head_idx_q + 2'd1;
      end
      bq_err <= overflow;
    end
  end

  assign bq_idle = (bq_rsp_cnt_q == {CNT_W{1'b0}});

endmodule
