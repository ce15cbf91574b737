// Receive buffer of 192 rows with a linked list of rows per class. A full
// row from the write queue gets a free row and is appended to its class's
// list, and one row a cycle is read for the readers in round robin and freed
// at once. A reader whose class has no row in the SRAM takes the new slots of
// its staging row, or of the write queue head, directly instead.

module cd_upk_buf (
    input  wire          lclk,
    input  wire          lrst_n,
    input  wire          buf_init,
    input  wire          buf_wq_valid,
    input  wire [   2:0] buf_wq_class,
    input  wire [ 511:0] buf_wq_data,
    output wire          buf_wq_pop,
    input  wire [2559:0] buf_stg_data,
    input  wire [   9:0] buf_stg_fill,
    input  wire [   4:0] buf_pend_zero,
    input  wire [  19:0] buf_rdr_occ,
    input  wire [  14:0] buf_rdr_need,
    input  wire [   4:0] buf_rdr_free,
    output reg  [  14:0] buf_in_cnt,
    output reg  [   9:0] buf_in_skip,
    output reg  [2559:0] buf_in_data,
    output reg  [   4:0] buf_row_free,
    output reg           buf_err,
    output wire          buf_idle
);

  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"
  `include "cd_upk_defs.vh"

  localparam integer CLASSES = CD_NUM_CLASSES;
  localparam integer ROWS = CD_RX_ROWS;
  localparam integer ADDR_W = CD_RX_ROW_ADDR_W;
  localparam integer ROW_W = CD_BEAT_W;
  localparam integer SLOTS = CD_SLOTS_PER_BEAT;
  localparam integer FILL_W = UPK_FILL_W;
  localparam integer OFFS_W = FILL_W + 1;
  localparam [OFFS_W-1:0] ROW_DONE = SLOTS[OFFS_W-1:0];
  localparam integer OCC_W = UPK_RDR_OCC_W;
  localparam integer CNT_W = UPK_ROW_CNT_W;
  localparam integer LAST_CLASS_I = CLASSES - 1;
  localparam [2:0] LAST_CLASS = LAST_CLASS_I[2:0];
  localparam [4:0] RDR_SLOTS = UPK_RDR_SLOTS[4:0];
  localparam [4:0] RDR_SLOTS_ONE = UPK_RDR_SLOTS_ONE[4:0];
  localparam [OCC_W-1:0] RDR_SPARE = UPK_RDR_SLOTS[OCC_W-1:0] - SLOTS[OCC_W-1:0];
  localparam [OCC_W-1:0] RDR_SPARE_ONE = UPK_RDR_SLOTS_ONE[OCC_W-1:0] - SLOTS[OCC_W-1:0];

  integer                      c;

  // Row links, shared by the class lists and the free list
  reg     [        ADDR_W-1:0] buf_next_q                                             [0:ROWS-1];

  // Class lists
  reg     [CLASSES*ADDR_W-1:0] buf_head_q;
  reg     [CLASSES*ADDR_W-1:0] buf_tail_q;
  reg     [ CLASSES*CNT_W-1:0] buf_cnt_q;
  reg     [CLASSES*OFFS_W-1:0] buf_offset_q;

  // Free rows, one bit each
  reg     [          ROWS-1:0] buf_free_q;

  // Read in flight
  reg                          buf_rd_busy_q;
  reg     [               2:0] buf_rd_cls_q;
  reg     [        OFFS_W-1:0] buf_rd_skip_q;

  // Allocate the lowest free row for the write queue head. The search is a
  // tree of four-way priority picks, 48 groups, then 12, 3 and 1.
  localparam integer G0 = ROWS / 4;
  localparam integer G1 = G0 / 4;
  localparam integer G2 = G1 / 4;

  reg     [          G0-1:0] free_any0;
  reg     [        2*G0-1:0] free_idx0;
  reg     [          G1-1:0] free_any1;
  reg     [        4*G1-1:0] free_idx1;
  reg     [          G2-1:0] free_any2;
  reg     [        6*G2-1:0] free_idx2;
  reg                        alloc_ok;
  reg     [      ADDR_W-1:0] alloc_row;
  integer                    g;
  integer                    q;

  always @(*) begin
    for (g = 0; g < G0; g = g + 1) begin
      free_any0[g] = |buf_free_q[4*g+:4];
      free_idx0[2*g+:2] = 2'd0;
      for (q = 3; q >= 0; q = q - 1) begin
        if (buf_free_q[4*g+q]) begin
          free_idx0[2*g+:2] = q[1:0];
        end
      end
    end
    for (g = 0; g < G1; g = g + 1) begin
      free_any1[g] = |free_any0[4*g+:4];
      free_idx1[4*g+:4] = 4'd0;
      for (q = 3; q >= 0; q = q - 1) begin
        if (free_any0[4*g+q]) begin
          free_idx1[4*g+:4] = {q[1:0], free_idx0[2*(4*g+q)+:2]};
        end
      end
    end
    for (g = 0; g < G2; g = g + 1) begin
      free_any2[g] = |free_any1[4*g+:4];
      free_idx2[6*g+:6] = 6'd0;
      for (q = 3; q >= 0; q = q - 1) begin
        if (free_any1[4*g+q]) begin
          free_idx2[6*g+:6] = {q[1:0], free_idx1[4*(4*g+q)+:4]};
        end
      end
    end
    alloc_ok  = |free_any2;
    alloc_row = {ADDR_W{1'b0}};
    for (q = G2 - 1; q >= 0; q = q - 1) begin
      if (free_any2[q]) begin
        alloc_row = {q[1:0], free_idx2[6*q+:6]};
      end
    end
  end

  wire wr_en = buf_wq_valid && alloc_ok;

  assign buf_wq_pop = buf_wq_valid;

  // Read arbitration, round robin over the classes
  reg     [CLASSES-1:0] rd_req;
  reg     [CLASSES-1:0] rd_grant;
  reg     [        2:0] rd_cls;
  reg                   rd_found;
  reg     [CLASSES-1:0] buf_rr_mask_q;

  // A row read now lands next cycle, so the reader must keep room for four
  // slots. For a class with rows in the SRAM only a landing read brings it
  // slots, so its take this cycle follows from registered state and ready.
  // The room is worked out both ways and the consumer's ready picks one, so
  // that ready, which arrives late, only passes a select and the arbiter.
  reg     [  OCC_W-1:0] rdr_view;
  reg     [  OCC_W-1:0] rdr_left;
  reg     [  OCC_W-1:0] rdr_spare;
  reg     [CLASSES-1:0] room_take;
  reg     [CLASSES-1:0] room_hold;
  reg     [CLASSES-1:0] rd_ask_hi;
  reg     [CLASSES-1:0] rd_pick_hi;
  reg     [CLASSES-1:0] rd_pick_all;
  reg                   rd_any_hi;

  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      rdr_spare = (c[2:0] == CD_CLASS_RD) ? RDR_SPARE_ONE : RDR_SPARE;
      rdr_view = buf_rdr_occ[c*OCC_W+:OCC_W];
      if (buf_rd_busy_q && buf_rd_cls_q == c[2:0]) begin
        rdr_view = rdr_view + {1'b0, ROW_DONE - buf_rd_skip_q};
      end
      rdr_left = (rdr_view >= {1'b0, buf_rdr_need[c*3+:3]}) ?
          rdr_view - {1'b0, buf_rdr_need[c*3+:3]} : rdr_view;
      room_take[c] = (buf_cnt_q[c*CNT_W+:CNT_W] != {CNT_W{1'b0}}) && (rdr_left <= rdr_spare);
      room_hold[c] = (buf_cnt_q[c*CNT_W+:CNT_W] != {CNT_W{1'b0}}) && (rdr_view <= rdr_spare);
    end
    rd_req = (buf_rdr_free & room_take) | (~buf_rdr_free & room_hold);

    // Lowest request at or above the round-robin pointer, else the lowest
    rd_ask_hi = rd_req & buf_rr_mask_q;
    rd_any_hi = |rd_ask_hi;
    for (c = 0; c < CLASSES; c = c + 1) begin
      rd_pick_hi[c] = rd_ask_hi[c];
      rd_pick_all[c] = rd_req[c];
      for (q = 0; q < c; q = q + 1) begin
        if (rd_ask_hi[q]) begin
          rd_pick_hi[c] = 1'b0;
        end
        if (rd_req[q]) begin
          rd_pick_all[c] = 1'b0;
        end
      end
    end
    rd_grant = rd_any_hi ? rd_pick_hi : rd_pick_all;
    rd_found = |rd_req;
    rd_cls   = 3'd0;
    for (c = 0; c < CLASSES; c = c + 1) begin
      if (rd_grant[c]) begin
        rd_cls = c[2:0];
      end
    end
  end

  // Head rows. A class read last cycle keeps the row it read in its head
  // register and moves on through the link of that row, so the table needs
  // one lookup only, at an address made of registers. The read address itself
  // drives every tile and is not registered again.
  reg  [      CLASSES-1:0] buf_popped_q;
  reg  [       ADDR_W-1:0] last_row;
  reg  [CLASSES*ADDR_W-1:0] head_now;
  reg  [       ADDR_W-1:0] rd_row;
  wire [       ADDR_W-1:0] link_next = buf_next_q[last_row];

  always @(*) begin
    last_row = {ADDR_W{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      last_row = last_row | ({ADDR_W{buf_popped_q[c]}} & buf_head_q[c*ADDR_W+:ADDR_W]);
    end
  end

  always @(*) begin
    rd_row = {ADDR_W{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      head_now[c*ADDR_W+:ADDR_W] = buf_popped_q[c] ? link_next : buf_head_q[c*ADDR_W+:ADDR_W];
      rd_row = rd_row | ({ADDR_W{rd_grant[c]}} & head_now[c*ADDR_W+:ADDR_W]);
    end
  end

  wire              rd_en = rd_found;
  wire [ ROW_W-1:0] rd_data;

  cd_ram_1r1w #(
      .DEPTH (ROWS),
      .WIDTH (ROW_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (lclk),
      .wr_en  (wr_en),
      .wr_addr(alloc_row),
      .wr_data(buf_wq_data),
      .rd_en  (rd_en),
      .rd_addr(rd_row),
      .rd_data(rd_data)
  );

  // A row read is free from the next cycle, so that the late read address
  // does not reach the mask. It is never the row allocated in that cycle.
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      buf_free_q <= {ROWS{1'b1}};
    end else if (buf_init) begin
      buf_free_q <= {ROWS{1'b1}};
    end else begin
      for (g = 0; g < ROWS; g = g + 1) begin
        if (buf_rd_busy_q && last_row == g[ADDR_W-1:0]) begin
          buf_free_q[g] <= 1'b1;
        end else if (wr_en && alloc_row == g[ADDR_W-1:0]) begin
          buf_free_q[g] <= 1'b0;
        end
      end
    end
  end

  // Links: append to the class tail
  wire [ADDR_W-1:0] wr_tail = buf_tail_q[buf_wq_class*ADDR_W+:ADDR_W];
  wire wr_link = wr_en && (buf_cnt_q[buf_wq_class*CNT_W+:CNT_W] != {CNT_W{1'b0}});

  always @(posedge lclk) begin
    if (wr_link) begin
      buf_next_q[wr_tail] <= alloc_row;
    end
  end

  // Slots a reader can take without the SRAM: from its staging row, or from
  // the write queue head when that row heads the class. The head row is
  // written to the SRAM in the same cycle, and the offset makes its later
  // read skip the slots taken here.
  reg [OFFS_W-1:0] stg_avail;
  reg [OFFS_W-1:0] wq_avail;
  reg [CLASSES-1:0] stg_take;
  reg [CLASSES-1:0] wq_take;
  reg head_here;

  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      stg_avail = {1'b0, buf_stg_fill[c*FILL_W+:FILL_W]} - buf_offset_q[c*OFFS_W+:OFFS_W];
      wq_avail = ROW_DONE - buf_offset_q[c*OFFS_W+:OFFS_W];
      head_here = (buf_cnt_q[c*CNT_W+:CNT_W] == {CNT_W{1'b0}}) &&
          !(buf_rd_busy_q && buf_rd_cls_q == c[2:0]);
      stg_take[c] = head_here && buf_pend_zero[c] &&
          ({1'b0, buf_stg_fill[c*FILL_W+:FILL_W]} > buf_offset_q[c*OFFS_W+:OFFS_W]) &&
          ({1'b0, buf_rdr_occ[c*OCC_W+:OCC_W]} + {2'd0, stg_avail} <= ((c[2:0] == CD_CLASS_RD) ? RDR_SLOTS_ONE : RDR_SLOTS));
      wq_take[c] = head_here && buf_wq_valid && buf_wq_class == c[2:0] &&
          (buf_offset_q[c*OFFS_W+:OFFS_W] != ROW_DONE) &&
          ({1'b0, buf_rdr_occ[c*OCC_W+:OCC_W]} + {2'd0, wq_avail} <= ((c[2:0] == CD_CLASS_RD) ? RDR_SLOTS_ONE : RDR_SLOTS));
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      buf_head_q    <= {CLASSES * ADDR_W{1'b0}};
      buf_popped_q  <= {CLASSES{1'b0}};
      buf_tail_q    <= {CLASSES * ADDR_W{1'b0}};
      buf_cnt_q     <= {CLASSES * CNT_W{1'b0}};
      buf_offset_q  <= {CLASSES * OFFS_W{1'b0}};
      buf_rd_busy_q <= 1'b0;
      buf_rd_cls_q  <= 3'd0;
      buf_rd_skip_q <= {OFFS_W{1'b0}};
      buf_rr_mask_q <= {CLASSES{1'b1}};
      buf_row_free  <= {CLASSES{1'b0}};
      buf_err       <= 1'b0;
    end else if (buf_init) begin
      buf_head_q    <= {CLASSES * ADDR_W{1'b0}};
      buf_popped_q  <= {CLASSES{1'b0}};
      buf_tail_q    <= {CLASSES * ADDR_W{1'b0}};
      buf_cnt_q     <= {CLASSES * CNT_W{1'b0}};
      buf_offset_q  <= {CLASSES * OFFS_W{1'b0}};
      buf_rd_busy_q <= 1'b0;
      buf_rd_cls_q  <= 3'd0;
      buf_rd_skip_q <= {OFFS_W{1'b0}};
      buf_rr_mask_q <= {CLASSES{1'b1}};
      buf_row_free  <= {CLASSES{1'b0}};
      buf_err       <= 1'b0;
    end else begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        if (wr_en && buf_wq_class == c[2:0]) begin
          buf_tail_q[c*ADDR_W+:ADDR_W] <= alloc_row;
        end
        // A row written behind the one read now is found through its link
        if (wr_en && buf_wq_class == c[2:0] && buf_cnt_q[c*CNT_W+:CNT_W] == {CNT_W{1'b0}}) begin
          buf_head_q[c*ADDR_W+:ADDR_W] <= alloc_row;
          buf_popped_q[c] <= 1'b0;
        end else begin
          buf_head_q[c*ADDR_W+:ADDR_W] <= head_now[c*ADDR_W+:ADDR_W];
          buf_popped_q[c] <= rd_grant[c];
        end
        buf_cnt_q[c*CNT_W+:CNT_W] <= buf_cnt_q[c*CNT_W+:CNT_W]
            + {{(CNT_W - 1) {1'b0}}, wr_en && buf_wq_class == c[2:0]}
            - {{(CNT_W - 1) {1'b0}}, rd_grant[c]};
        if (rd_grant[c]) begin
          buf_offset_q[c*OFFS_W+:OFFS_W] <= {OFFS_W{1'b0}};
        end else if (wq_take[c]) begin
          buf_offset_q[c*OFFS_W+:OFFS_W] <= ROW_DONE;
        end else if (stg_take[c]) begin
          buf_offset_q[c*OFFS_W+:OFFS_W] <= {1'b0, buf_stg_fill[c*FILL_W+:FILL_W]};
        end
      end
      buf_rd_busy_q <= rd_en;
      if (rd_en) begin
        buf_rd_cls_q  <= rd_cls;
        buf_rd_skip_q <= buf_offset_q[rd_cls*OFFS_W+:OFFS_W];
        buf_rr_mask_q <= (rd_cls == LAST_CLASS) ? {CLASSES{1'b1}} : ~((rd_grant << 1) - 1'b1);
      end
      buf_row_free <= rd_grant;
      buf_err      <= buf_wq_valid && !alloc_ok;
    end
  end

  // Rows handed to each reader, with the first slot to take. The three
  // sources are exclusive, so the data select is a one-hot AND-OR.
  reg land;

  always @(*) begin
    buf_in_cnt  = {CLASSES * 3{1'b0}};
    buf_in_skip = {CLASSES * FILL_W{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      land = buf_rd_busy_q && buf_rd_cls_q == c[2:0];
      if (land) begin
        buf_in_cnt[c*3+:3] = ROW_DONE - buf_rd_skip_q;
        buf_in_skip[c*FILL_W+:FILL_W] = buf_rd_skip_q[FILL_W-1:0];
      end else if (wq_take[c]) begin
        buf_in_cnt[c*3+:3] = ROW_DONE - buf_offset_q[c*OFFS_W+:OFFS_W];
        buf_in_skip[c*FILL_W+:FILL_W] = buf_offset_q[c*OFFS_W+:FILL_W];
      end else if (stg_take[c]) begin
        buf_in_cnt[c*3+:3] = {1'b0, buf_stg_fill[c*FILL_W+:FILL_W]} -
            buf_offset_q[c*OFFS_W+:OFFS_W];
        buf_in_skip[c*FILL_W+:FILL_W] = buf_offset_q[c*OFFS_W+:FILL_W];
      end
      buf_in_data[c*ROW_W+:ROW_W] = ({ROW_W{land}} & rd_data) |
          ({ROW_W{wq_take[c]}} & buf_wq_data) |
          ({ROW_W{stg_take[c]}} & buf_stg_data[c*ROW_W+:ROW_W]);
    end
  end

  // Empty when every slot has gone to a reader
  reg stg_left;

  always @(*) begin
    stg_left = 1'b0;
    for (c = 0; c < CLASSES; c = c + 1) begin
      if ({1'b0, buf_stg_fill[c*FILL_W+:FILL_W]} != buf_offset_q[c*OFFS_W+:OFFS_W]) begin
        stg_left = 1'b1;
      end
    end
  end

  assign buf_idle = (buf_cnt_q == {CLASSES * CNT_W{1'b0}}) && (&buf_pend_zero) &&
      !buf_rd_busy_q && !stg_left && !buf_wq_valid;

endmodule
