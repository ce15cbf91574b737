// Slot buffer and flit framer of the packer. Slots arrive up to eight a cycle
// and are written into a circular buffer at the write pointer, which rotates
// them by the pointer's low bits. A flit starts when fifteen slots are buffered
// (fourteen with FEC on, which keeps slot 14 for the parity), or earlier when
// the input side says nothing more is coming, and then leaves as four
// registered beats on consecutive cycles while cd_rtx is ready. Each beat takes
// whatever is buffered when it leaves, so slots written after a short flit has
// started still join it until one of its beats goes out short.

module cd_pck_flit (
    lclk,
    lrst_n,
    pck_flit_flush,
    trn_link_up,
    trn_fec_on,
    pck_wr_cnt_s1,
    pck_wr_slots_s1,
    pck_close_ok_s1,
    pck_close_hold_s1,
    pck_bypass_ok_s1,
    pck_space_ok,
    pck_rtx_valid,
    pck_rtx_data,
    pck_rtx_beat,
    rtx_pck_ready,
    pck_flit_idle,
    pck_buf_fill
);

  `include "cd_flit_defs.vh"

  localparam integer BUF_SLOTS = 32;
  localparam integer PTR_W = 5;
  localparam integer BANKS = 4;
  localparam integer BANK_W = 2;
  localparam integer ROWS = BUF_SLOTS / BANKS;
  localparam integer ROW_W = PTR_W - BANK_W;
  localparam integer FILL_W = 6;
  localparam integer LEFT_W = 4;
  localparam integer WR_CNT_W = 4;
  localparam integer HOLD_W = 2;
  localparam [HOLD_W-1:0] HOLD_MAX = 2'd3;
  localparam integer WR_SLOTS = 2 * CD_SLOTS_PER_BEAT;
  localparam integer SPACE_MAX = BUF_SLOTS - WR_SLOTS;
  localparam integer BEAT_LAST_I = CD_FLIT_BEATS - 1;
  localparam integer LAST_BEAT_SLOTS_I = CD_SLOTS_PER_BEAT - 1;
  localparam [CD_BEAT_IDX_W-1:0] BEAT_LAST = BEAT_LAST_I[CD_BEAT_IDX_W-1:0];
  localparam [LEFT_W-1:0] FLIT_FULL = CD_FLIT_SLOTS[LEFT_W-1:0];
  localparam [LEFT_W-1:0] FLIT_FULL_FEC = FLIT_FULL - 1'b1;
  localparam [LEFT_W-1:0] BEAT_SLOTS = CD_SLOTS_PER_BEAT[LEFT_W-1:0];
  localparam [LEFT_W-1:0] LAST_BEAT_SLOTS = LAST_BEAT_SLOTS_I[LEFT_W-1:0];

  input wire lclk;
  input wire lrst_n;
  input wire pck_flit_flush;
  input wire trn_link_up;
  input wire trn_fec_on;
  input wire [WR_CNT_W-1:0] pck_wr_cnt_s1;
  input wire [2*CD_BEAT_W-1:0] pck_wr_slots_s1;
  input wire pck_close_ok_s1;
  input wire pck_close_hold_s1;
  input wire pck_bypass_ok_s1;
  output reg pck_space_ok;
  output reg pck_rtx_valid;
  output reg [CD_BEAT_W-1:0] pck_rtx_data;
  output reg [CD_BEAT_IDX_W-1:0] pck_rtx_beat;
  input wire rtx_pck_ready;
  output wire pck_flit_idle;
  output wire [FILL_W-1:0] pck_buf_fill;

  // Slot buffer
  reg     [    CD_SLOT_W-1:0] pck_buf_s2         [0:BUF_SLOTS-1];
  reg     [        PTR_W-1:0] pck_buf_wr_ptr_s2;
  reg     [        PTR_W-1:0] pck_buf_rd_ptr_s2;
  reg     [       FILL_W-1:0] pck_buf_fill_s2;

  // Flit in progress
  reg                         pck_flit_active_s3;
  reg     [CD_BEAT_IDX_W-1:0] pck_flit_beat_s3;
  reg                         pck_flit_cut_s3;
  reg     [       HOLD_W-1:0] pck_hold_cnt_s3;

  reg                         pck_out_load;
  reg                         pck_start_full;
  reg                         pck_start;
  reg                         pck_close;
  reg                         pck_close_wait;
  reg                         pck_bypass;
  reg                         pck_emit;
  reg     [CD_BEAT_IDX_W-1:0] pck_beat_idx;
  reg     [       LEFT_W-1:0] pck_beat_left;
  reg     [       LEFT_W-1:0] pck_beat_cap;
  reg     [       LEFT_W-1:0] pck_beat_cnt;
  reg     [    CD_BEAT_W-1:0] pck_beat_data;
  reg     [       BANK_W-1:0] pck_rd_bank;
  reg     [        ROW_W-1:0] pck_bank_row;
  reg     [    CD_SLOT_W-1:0] pck_bank_slot;
  reg     [    CD_BEAT_W-1:0] pck_bank_data;
  reg     [        PTR_W-1:0] pck_wr_off;
  reg     [    BUF_SLOTS-1:0] pck_wr_en;
  reg     [  BUF_SLOTS*3-1:0] pck_wr_sel;
  reg     [       FILL_W-1:0] pck_fill_next;
  reg     [        PTR_W-1:0] pck_rd_ptr_next;
  reg     [        PTR_W-1:0] pck_wr_ptr_next;
  reg     [       LEFT_W-1:0] pck_flit_full;
  reg     [       LEFT_W-1:0] pck_fill_cap;
  reg     [       LEFT_W-1:0] pck_last_cap;
  integer                     slot;
  integer                     pos;
  integer                     bank;
  integer                     row;

  // Pointer arithmetic modulo the buffer size, a power of two
  function automatic [PTR_W-1:0] ptr_add;
    input [PTR_W-1:0] base;
    input [PTR_W-1:0] step;
    begin
      ptr_add = base + step;
    end
  endfunction

  // The four slots of a beat sit in four different banks (address modulo
  // four), so each bank needs one 8-way read and a rotation puts them in order
  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      pck_bank_row = pck_buf_rd_ptr_s2[PTR_W-1:BANK_W] +
          {{(ROW_W - 1) {1'b0}}, (bank[BANK_W-1:0] < pck_buf_rd_ptr_s2[BANK_W-1:0])};
      pck_bank_slot = {CD_SLOT_W{1'b0}};
      for (row = 0; row < ROWS; row = row + 1) begin
        pck_bank_slot = pck_bank_slot |
            ({CD_SLOT_W{pck_bank_row == row[ROW_W-1:0]}} & pck_buf_s2[row*BANKS+bank]);
      end
      pck_bank_data[bank*CD_SLOT_W+:CD_SLOT_W] = pck_bank_slot;
    end
  end

  // Next beat
  always @(*) begin
    pck_out_load = !pck_rtx_valid || rtx_pck_ready;
    pck_flit_full = trn_fec_on ? FLIT_FULL_FEC : FLIT_FULL;
    pck_last_cap = trn_fec_on ? LAST_BEAT_SLOTS - 1'b1 : LAST_BEAT_SLOTS;
    pck_start_full = (pck_buf_fill_s2 >= {{(FILL_W - LEFT_W) {1'b0}}, pck_flit_full});

    // Slots written into an idle packer that close their flit at once go
    // straight to the output register, which saves a cycle on a lone AR
    pck_bypass = !pck_flit_active_s3 && pck_out_load && trn_link_up && !pck_flit_flush &&
        (pck_buf_fill_s2 == {FILL_W{1'b0}}) && (pck_wr_cnt_s1 != {WR_CNT_W{1'b0}}) &&
        (pck_wr_cnt_s1 <= BEAT_SLOTS) && pck_bypass_ok_s1;

    // A short flit waits at most HOLD_MAX cycles for a stream's next message
    pck_close = pck_buf_fill_s2 != {FILL_W{1'b0}} && pck_close_ok_s1;
    pck_close_wait = pck_close && pck_close_hold_s1 && (pck_hold_cnt_s3 != HOLD_MAX);
    pck_start = !pck_flit_active_s3 && pck_out_load && trn_link_up && !pck_flit_flush &&
        (pck_start_full || (pck_close && !pck_close_wait) || pck_bypass);
    pck_emit = pck_out_load && !pck_flit_flush && (pck_flit_active_s3 || pck_start);
    pck_beat_idx = pck_flit_active_s3 ? pck_flit_beat_s3 : {CD_BEAT_IDX_W{1'b0}};

    // Slots for this beat. A flit whose earlier beat went out short has ended
    // its payload, and the rest of it stays zero.
    pck_fill_cap = (pck_buf_fill_s2 >= {{(FILL_W - LEFT_W) {1'b0}}, BEAT_SLOTS}) ? BEAT_SLOTS :
        pck_buf_fill_s2[LEFT_W-1:0];
    if (pck_flit_active_s3 && pck_flit_cut_s3) begin
      pck_beat_left = {LEFT_W{1'b0}};
    end else if (pck_bypass) begin
      pck_beat_left = pck_wr_cnt_s1;
    end else begin
      pck_beat_left = pck_fill_cap;
    end
    pck_beat_cap  = (pck_beat_idx == BEAT_LAST) ? pck_last_cap : BEAT_SLOTS;
    pck_beat_cnt  = (pck_beat_left < pck_beat_cap) ? pck_beat_left : pck_beat_cap;
    pck_beat_data = {CD_BEAT_W{1'b0}};
    for (slot = 0; slot < CD_SLOTS_PER_BEAT; slot = slot + 1) begin
      pck_rd_bank = pck_buf_rd_ptr_s2[BANK_W-1:0] + slot[BANK_W-1:0];
      if (slot < pck_beat_cnt) begin
        pck_beat_data[slot*CD_SLOT_W+:CD_SLOT_W] = pck_bypass ?
            pck_wr_slots_s1[slot*CD_SLOT_W+:CD_SLOT_W] :
            pck_bank_data[pck_rd_bank*CD_SLOT_W+:CD_SLOT_W];
      end
    end
  end

  // Buffer writes, rotated by the write pointer
  always @(*) begin
    for (pos = 0; pos < BUF_SLOTS; pos = pos + 1) begin
      pck_wr_off = pos[PTR_W-1:0] - pck_buf_wr_ptr_s2;
      pck_wr_en[pos] = ({1'b0, pck_wr_off} < {{(PTR_W + 1 - WR_CNT_W) {1'b0}}, pck_wr_cnt_s1});
      pck_wr_sel[pos*3+:3] = pck_wr_off[2:0];
    end
  end

  always @(posedge lclk) begin
    for (pos = 0; pos < BUF_SLOTS; pos = pos + 1) begin
      if (pck_wr_en[pos]) begin
        pck_buf_s2[pos] <= pck_wr_slots_s1[pck_wr_sel[pos*3+:3]*CD_SLOT_W+:CD_SLOT_W];
      end
    end
  end

  // Pointers and fill
  always @(*) begin
    pck_wr_ptr_next = ptr_add(pck_buf_wr_ptr_s2, {{(PTR_W - WR_CNT_W) {1'b0}}, pck_wr_cnt_s1});
    pck_rd_ptr_next = pck_buf_rd_ptr_s2;
    pck_fill_next   = pck_buf_fill_s2 + {{(FILL_W - WR_CNT_W) {1'b0}}, pck_wr_cnt_s1};
    if (pck_emit) begin
      pck_rd_ptr_next = ptr_add(pck_buf_rd_ptr_s2, {{(PTR_W - LEFT_W) {1'b0}}, pck_beat_cnt});
      pck_fill_next   = pck_fill_next - {{(FILL_W - LEFT_W) {1'b0}}, pck_beat_cnt};
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pck_buf_wr_ptr_s2 <= {PTR_W{1'b0}};
      pck_buf_rd_ptr_s2 <= {PTR_W{1'b0}};
      pck_buf_fill_s2   <= {FILL_W{1'b0}};
      pck_space_ok      <= 1'b1;
    end else if (pck_flit_flush) begin
      pck_buf_wr_ptr_s2 <= {PTR_W{1'b0}};
      pck_buf_rd_ptr_s2 <= {PTR_W{1'b0}};
      pck_buf_fill_s2   <= {FILL_W{1'b0}};
      pck_space_ok      <= 1'b1;
    end else begin
      pck_buf_wr_ptr_s2 <= pck_wr_ptr_next;
      pck_buf_rd_ptr_s2 <= pck_rd_ptr_next;
      pck_buf_fill_s2   <= pck_fill_next;
      pck_space_ok      <= (pck_fill_next <= SPACE_MAX[FILL_W-1:0]);
    end
  end

  // Cycles a short flit has waited
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pck_hold_cnt_s3 <= {HOLD_W{1'b0}};
    end else if (pck_flit_flush || pck_start) begin
      pck_hold_cnt_s3 <= {HOLD_W{1'b0}};
    end else if (!pck_flit_active_s3 && pck_out_load && trn_link_up && pck_close_wait) begin
      pck_hold_cnt_s3 <= pck_hold_cnt_s3 + 1'b1;
    end
  end

  // Flit state
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pck_flit_active_s3 <= 1'b0;
      pck_flit_beat_s3   <= {CD_BEAT_IDX_W{1'b0}};
      pck_flit_cut_s3    <= 1'b0;
    end else if (pck_flit_flush) begin
      pck_flit_active_s3 <= 1'b0;
      pck_flit_beat_s3   <= {CD_BEAT_IDX_W{1'b0}};
      pck_flit_cut_s3    <= 1'b0;
    end else if (pck_emit) begin
      pck_flit_active_s3 <= (pck_beat_idx != BEAT_LAST);
      pck_flit_beat_s3   <= pck_beat_idx + 1'b1;
      pck_flit_cut_s3    <= (pck_beat_cnt != pck_beat_cap);
    end
  end

  // Output beat
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pck_rtx_valid <= 1'b0;
      pck_rtx_beat  <= {CD_BEAT_IDX_W{1'b0}};
    end else if (pck_flit_flush) begin
      pck_rtx_valid <= 1'b0;
      pck_rtx_beat  <= {CD_BEAT_IDX_W{1'b0}};
    end else if (pck_emit) begin
      pck_rtx_valid <= 1'b1;
      pck_rtx_beat  <= pck_beat_idx;
    end else if (rtx_pck_ready) begin
      pck_rtx_valid <= 1'b0;
    end
  end

  always @(posedge lclk) begin
    if (pck_emit) begin
      pck_rtx_data <= pck_beat_data;
    end
  end

  assign pck_buf_fill = pck_buf_fill_s2;
  assign pck_flit_idle = (pck_buf_fill_s2 == {FILL_W{1'b0}}) && !pck_rtx_valid && !pck_flit_active_s3;

endmodule
