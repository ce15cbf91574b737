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
  localparam [ADDR_W-1:0] LAST_FRESH = ROWS[ADDR_W-1:0];
  localparam integer LAST_CLASS_I = CLASSES - 1;
  localparam [2:0] LAST_CLASS = LAST_CLASS_I[2:0];
  localparam [4:0] RDR_SLOTS = UPK_RDR_SLOTS[4:0];

  integer                      c;

  // Row links, shared by the class lists and the free list
  reg     [        ADDR_W-1:0] buf_next_q                                             [0:ROWS-1];

  // Class lists
  reg     [CLASSES*ADDR_W-1:0] buf_head_q;
  reg     [CLASSES*ADDR_W-1:0] buf_tail_q;
  reg     [ CLASSES*CNT_W-1:0] buf_cnt_q;
  reg     [CLASSES*OFFS_W-1:0] buf_offset_q;

  // Free rows: never used since init, then the free list
  reg     [        ADDR_W-1:0] buf_fresh_q;
  reg     [        ADDR_W-1:0] buf_free_head_q;
  reg     [        ADDR_W-1:0] buf_free_tail_q;
  reg     [         CNT_W-1:0] buf_free_cnt_q;

  // Read in flight
  reg                          buf_rd_busy_q;
  reg     [               2:0] buf_rd_cls_q;
  reg     [        OFFS_W-1:0] buf_rd_skip_q;

  // Allocate a row for the write queue head
  wire                         fresh_left = (buf_fresh_q != LAST_FRESH);
  wire                         free_left = (buf_free_cnt_q != {CNT_W{1'b0}});
  wire                         alloc_ok = fresh_left || free_left;
  wire                         alloc_list = buf_wq_valid && !fresh_left && free_left;
  wire    [        ADDR_W-1:0] alloc_row = fresh_left ? buf_fresh_q : buf_free_head_q;
  wire                         wr_en = buf_wq_valid && alloc_ok;

  assign buf_wq_pop = buf_wq_valid;

  // Read arbitration, round robin over the classes
  reg     [CLASSES-1:0] rd_req;
  reg     [CLASSES-1:0] rd_grant;
  reg     [        2:0] rd_cls;
  reg     [        2:0] buf_rr_q;
  reg                   rd_found;
  integer               step;
  integer               cand;

  // A row read now lands next cycle, so the reader must keep room for four
  // slots. For a class with rows in the SRAM only a landing read brings it
  // slots, so its take this cycle follows from registered state and ready.
  reg     [  OCC_W-1:0] rdr_view;
  reg     [        2:0] rdr_take;
  reg     [CLASSES-1:0] rdr_room;

  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      rdr_view = buf_rdr_occ[c*OCC_W+:OCC_W];
      if (buf_rd_busy_q && buf_rd_cls_q == c[2:0]) begin
        rdr_view = rdr_view + {1'b0, ROW_DONE - buf_rd_skip_q};
      end
      rdr_take = (buf_rdr_free[c] && rdr_view >= {1'b0, buf_rdr_need[c*3+:3]}) ?
          buf_rdr_need[c*3+:3] : 3'd0;
      rdr_room[c] = (rdr_view - {1'b0, rdr_take} <= {1'b0, ROW_DONE});
      rd_req[c] = (buf_cnt_q[c*CNT_W+:CNT_W] != {CNT_W{1'b0}}) && rdr_room[c];
    end
    rd_grant = {CLASSES{1'b0}};
    rd_cls   = 3'd0;
    rd_found = 1'b0;
    for (step = 0; step < CLASSES; step = step + 1) begin
      cand = {29'd0, buf_rr_q} + step;
      if (cand >= CLASSES) begin
        cand = cand - CLASSES;
      end
      if (!rd_found && rd_req[cand]) begin
        rd_found = 1'b1;
        rd_grant[cand] = 1'b1;
        rd_cls = cand[2:0];
      end
    end
  end

  wire              rd_en = rd_found;
  wire [ADDR_W-1:0] rd_row = buf_head_q[rd_cls*ADDR_W+:ADDR_W];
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

  // Free list update; a row read now is freed now
  wire free_push = rd_en;
  wire free_reuse_head = (buf_free_cnt_q == {CNT_W{1'b0}}) ||
      (buf_free_cnt_q == {{(CNT_W - 1) {1'b0}}, 1'b1} && alloc_list);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      buf_fresh_q     <= {ADDR_W{1'b0}};
      buf_free_head_q <= {ADDR_W{1'b0}};
      buf_free_tail_q <= {ADDR_W{1'b0}};
      buf_free_cnt_q  <= {CNT_W{1'b0}};
    end else if (buf_init) begin
      buf_fresh_q     <= {ADDR_W{1'b0}};
      buf_free_head_q <= {ADDR_W{1'b0}};
      buf_free_tail_q <= {ADDR_W{1'b0}};
      buf_free_cnt_q  <= {CNT_W{1'b0}};
    end else begin
      if (buf_wq_valid && fresh_left) begin
        buf_fresh_q <= buf_fresh_q + 1'b1;
      end
      if (free_push && free_reuse_head) begin
        buf_free_head_q <= rd_row;
      end else if (alloc_list) begin
        buf_free_head_q <= buf_next_q[buf_free_head_q];
      end
      if (free_push) begin
        buf_free_tail_q <= rd_row;
      end
      buf_free_cnt_q <= buf_free_cnt_q + {{(CNT_W - 1) {1'b0}}, free_push}
          - {{(CNT_W - 1) {1'b0}}, alloc_list};
    end
  end

  // Links: append to the class tail and to the free tail, never the same row
  wire [ADDR_W-1:0] wr_tail = buf_tail_q[buf_wq_class*ADDR_W+:ADDR_W];
  wire wr_link = wr_en && (buf_cnt_q[buf_wq_class*CNT_W+:CNT_W] != {CNT_W{1'b0}});

  always @(posedge lclk) begin
    if (wr_link) begin
      buf_next_q[wr_tail] <= alloc_row;
    end
    if (free_push && !free_reuse_head) begin
      buf_next_q[buf_free_tail_q] <= rd_row;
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
          ({1'b0, buf_rdr_occ[c*OCC_W+:OCC_W]} + {2'd0, stg_avail} <= RDR_SLOTS);
      wq_take[c] = head_here && buf_wq_valid && buf_wq_class == c[2:0] &&
          (buf_offset_q[c*OFFS_W+:OFFS_W] != ROW_DONE) &&
          ({1'b0, buf_rdr_occ[c*OCC_W+:OCC_W]} + {2'd0, wq_avail} <= RDR_SLOTS);
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      buf_head_q    <= {CLASSES * ADDR_W{1'b0}};
      buf_tail_q    <= {CLASSES * ADDR_W{1'b0}};
      buf_cnt_q     <= {CLASSES * CNT_W{1'b0}};
      buf_offset_q  <= {CLASSES * OFFS_W{1'b0}};
      buf_rd_busy_q <= 1'b0;
      buf_rd_cls_q  <= 3'd0;
      buf_rd_skip_q <= {OFFS_W{1'b0}};
      buf_rr_q      <= 3'd0;
      buf_row_free  <= {CLASSES{1'b0}};
      buf_err       <= 1'b0;
    end else if (buf_init) begin
      buf_head_q    <= {CLASSES * ADDR_W{1'b0}};
      buf_tail_q    <= {CLASSES * ADDR_W{1'b0}};
      buf_cnt_q     <= {CLASSES * CNT_W{1'b0}};
      buf_offset_q  <= {CLASSES * OFFS_W{1'b0}};
      buf_rd_busy_q <= 1'b0;
      buf_rd_cls_q  <= 3'd0;
      buf_rd_skip_q <= {OFFS_W{1'b0}};
      buf_rr_q      <= 3'd0;
      buf_row_free  <= {CLASSES{1'b0}};
      buf_err       <= 1'b0;
    end else begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        if (wr_en && buf_wq_class == c[2:0]) begin
          buf_tail_q[c*ADDR_W+:ADDR_W] <= alloc_row;
        end
        if (wr_en && buf_wq_class == c[2:0] &&
            (buf_cnt_q[c*CNT_W+:CNT_W] == {CNT_W{1'b0}} ||
             (buf_cnt_q[c*CNT_W+:CNT_W] == {{(CNT_W - 1) {1'b0}}, 1'b1} && rd_grant[c]))) begin
          buf_head_q[c*ADDR_W+:ADDR_W] <= alloc_row;
        end else if (rd_grant[c]) begin
          buf_head_q[c*ADDR_W+:ADDR_W] <= buf_next_q[buf_head_q[c*ADDR_W+:ADDR_W]];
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
        buf_rr_q      <= (rd_cls == LAST_CLASS) ? 3'd0 : rd_cls + 3'd1;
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
