// B queue: up to 64 write responses kept as B slots in four banks, so that
// all four slots of one beat can be written in the same cycle. The head slot
// is handed out one response per handshake.

module cd_upk_bq (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         bq_init,
    input  wire [  3:0] bq_in_valid,
    input  wire [511:0] bq_in_data,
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
  localparam integer BANKS = UPK_BQ_BANKS;
  localparam integer PTR_W = UPK_BQ_PTR_W;
  localparam integer CNT_W = UPK_BQ_CNT_W;
  localparam integer ENTRY_W = UPK_BQ_SLOT_W;
  localparam integer AW = UPK_BQ_BANK_ADDR_W;
  localparam [CNT_W-1:0] QUEUE_MAX = CD_B_QUEUE[CNT_W-1:0];

  // Stored fields, relative to slot bit 8
  localparam integer RSP_LSB = CD_B_RSP_LSB - CD_B_NRSP_LSB;
  localparam integer RSP_USED_W = CD_BRSP_USER_LSB + CD_AXI_USER_W;

  integer             i;
  integer             b;

  reg     [PTR_W-1:0] bq_wr_ptr_q;
  reg     [PTR_W-1:0] bq_rd_ptr_q;
  reg     [CNT_W-1:0] bq_unread_q;
  reg     [CNT_W-1:0] bq_rsp_cnt_q;
  reg                 bq_head_valid_q;
  reg     [      1:0] bq_head_bank_q;
  reg     [      1:0] bq_head_idx_q;

  // Accept slots in order while the responses fit
  reg     [SLOTS-1:0] accept;
  reg     [CNT_W-1:0] rsp_sum;
  reg     [      2:0] slots_in;
  reg     [PTR_W-1:0] slot_ptr        [0:SLOTS-1];
  reg     [CNT_W-1:0] need;
  reg                 overflow;

  always @(*) begin
    rsp_sum  = {CNT_W{1'b0}};
    slots_in = 3'd0;
    overflow = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      accept[i] = 1'b0;
      slot_ptr[i] = bq_wr_ptr_q + {{(PTR_W - 3) {1'b0}}, slots_in};
      need        = bq_rsp_cnt_q + rsp_sum + {{(CNT_W - 2) {1'b0}}, bq_in_data[i*CD_SLOT_W+CD_B_NRSP_LSB+:2]}
          + {{(CNT_W - 1) {1'b0}}, 1'b1};
      if (bq_in_valid[i]) begin
        if (!overflow && need <= QUEUE_MAX) begin
          accept[i] = 1'b1;
          rsp_sum   = need - bq_rsp_cnt_q;
          slots_in  = slots_in + 3'd1;
        end else begin
          overflow = 1'b1;
        end
      end
    end
  end

  // Bank writes: the k-th accepted slot goes to bank (write pointer + k) mod 4
  reg [   BANKS-1:0] bank_wr_en;
  reg [AW*BANKS-1:0] bank_wr_addr;
  reg [ENTRY_W*BANKS-1:0] bank_wr_data;

  always @(*) begin
    bank_wr_en   = {BANKS{1'b0}};
    bank_wr_addr = {AW * BANKS{1'b0}};
    bank_wr_data = {ENTRY_W * BANKS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        if (accept[i] && slot_ptr[i][1:0] == b[1:0]) begin
          bank_wr_en[b] = 1'b1;
          bank_wr_addr[b*AW+:AW] = slot_ptr[i][PTR_W-1:2];
          bank_wr_data[b*ENTRY_W+:ENTRY_W] = bq_in_data[i*CD_SLOT_W+CD_B_NRSP_LSB+:ENTRY_W];
        end
      end
    end
  end

  // Head slot: read when the queue holds a slot and the head is free or finishing
  wire [ENTRY_W*BANKS-1:0] bank_rd_data;
  wire [ENTRY_W-1:0] head = bank_rd_data[bq_head_bank_q*ENTRY_W+:ENTRY_W];
  wire handshake = bq_head_valid_q && bq_out_ready;
  wire head_done = handshake && (bq_head_idx_q == head[1:0]);
  wire rd_en = (bq_unread_q != {CNT_W{1'b0}}) && (!bq_head_valid_q || head_done);

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      cd_ram_1r1w #(
          .DEPTH (UPK_BQ_BANK_DEPTH),
          .WIDTH (ENTRY_W),
          .ADDR_W(AW)
      ) u_ram (
          .clk    (lclk),
          .wr_en  (bank_wr_en[gb]),
          .wr_addr(bank_wr_addr[gb*AW+:AW]),
          .wr_data(bank_wr_data[gb*ENTRY_W+:ENTRY_W]),
          .rd_en  (rd_en && bq_rd_ptr_q[1:0] == gb),
          .rd_addr(bq_rd_ptr_q[PTR_W-1:2]),
          .rd_data(bank_rd_data[gb*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  wire [RSP_USED_W-1:0] rsp = head[RSP_LSB+bq_head_idx_q*CD_B_RSP_W+:RSP_USED_W];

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
      bq_head_bank_q  <= 2'd0;
      bq_head_idx_q   <= 2'd0;
      bq_err          <= 1'b0;
    end else if (bq_init) begin
      bq_wr_ptr_q     <= {PTR_W{1'b0}};
      bq_rd_ptr_q     <= {PTR_W{1'b0}};
      bq_unread_q     <= {CNT_W{1'b0}};
      bq_rsp_cnt_q    <= {CNT_W{1'b0}};
      bq_head_valid_q <= 1'b0;
      bq_head_bank_q  <= 2'd0;
      bq_head_idx_q   <= 2'd0;
      bq_err          <= 1'b0;
    end else begin
      bq_wr_ptr_q <= bq_wr_ptr_q + {{(PTR_W - 3) {1'b0}}, slots_in};
      bq_unread_q <= bq_unread_q + {{(CNT_W - 3) {1'b0}}, slots_in} - {{(CNT_W - 1) {1'b0}}, rd_en};
      bq_rsp_cnt_q <= bq_rsp_cnt_q + rsp_sum - {{(CNT_W - 1) {1'b0}}, handshake};
      if (rd_en) begin
        bq_rd_ptr_q     <= bq_rd_ptr_q + 1'b1;
        bq_head_valid_q <= 1'b1;
        bq_head_bank_q  <= bq_rd_ptr_q[1:0];
        bq_head_idx_q   <= 2'd0;
      end else if (head_done) begin
        bq_head_valid_q <= 1'b0;
      end else if (handshake) begin
        bq_head_idx_q <= bq_head_idx_q + 2'd1;
      end
      bq_err <= overflow;
    end
  end

  assign bq_idle = (bq_rsp_cnt_q == {CNT_W{1'b0}});

endmodule
