// Flit payload parser with per-class staging rows. Each beat's four slots are
// walked in order to find headers and the message each slot belongs to, then
// the slots of every class are packed at the end of that class's staging row.
// A full row goes into a small write queue for the receive SRAM, and the
// remainder starts the next staging row. B slots and credit-release LMs leave
// here for the B queue and cd_crd.

module cd_upk_prs (
    input  wire          lclk,
    input  wire          lrst_n,
    input  wire          prs_init,
    input  wire          prs_in_valid,
    input  wire [ 511:0] prs_in_data,
    input  wire [   1:0] prs_in_beat,
    input  wire [  39:0] prs_limit,
    output wire [2559:0] prs_stg_data,
    output wire [   9:0] prs_stg_fill,
    output wire [   4:0] prs_pend_zero,
    output reg  [2559:0] prs_wq_oldest,
    output wire          prs_wq_valid,
    output wire [   2:0] prs_wq_class,
    output wire [ 511:0] prs_wq_data,
    input  wire          prs_wq_pop,
    output wire [   3:0] prs_b_valid,
    output reg           prs_lm_valid,
    output reg  [ 127:0] prs_lm_data,
    output reg           prs_wlm_valid,
    output reg  [   1:0] prs_wlm_width,
    output reg  [   7:0] prs_wlm_epoch,
    output reg           prs_err,
    output wire          prs_idle
);

  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"
  `include "cd_upk_defs.vh"

  localparam integer SLOTS = CD_SLOTS_PER_BEAT;
  localparam integer CLASSES = CD_NUM_CLASSES;
  localparam integer ROW_W = CD_BEAT_W;
  localparam integer PEND_W = UPK_WQ_PTR_W + 1;

  integer i;
  integer p;
  integer c;
  integer e;

  // Header decode of every slot position
  wire    [SLOTS-1:0] hdr_known;
  wire    [  3*SLOTS-1:0] hdr_kind;
  wire    [  7*SLOTS-1:0] hdr_len;

  genvar gs;
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_hdr
      wire [3:0] side_unused;
      wire [4:0] beats_unused;
      wire [2:0] nrsp_unused;

      cd_upk_hdr u_hdr (
          .hdr_slot (prs_in_data[gs*CD_SLOT_W+:CD_SLOT_W]),
          .hdr_known(hdr_known[gs]),
          .hdr_kind (hdr_kind[gs*3+:3]),
          .hdr_side (side_unused),
          .hdr_beats(beats_unused),
          .hdr_len  (hdr_len[gs*7+:7]),
          .hdr_nrsp (nrsp_unused)
      );
    end
  endgenerate

  // Parse state carried between beats and flits
  reg [CD_MSG_LEN_W-1:0] prs_rem_q;
  reg [             2:0] prs_cls_q;
  reg                    prs_end_q;

  reg [CD_MSG_LEN_W-1:0] rem_v;
  reg [             2:0] cls_v;
  reg                    end_v;
  reg                    bad_v;
  reg [     3*SLOTS-1:0] prs_kind;

  // Walk the slots
  always @(*) begin
    rem_v    = prs_rem_q;
    cls_v    = prs_cls_q;
    end_v    = (prs_in_beat == 2'd0) ? 1'b0 : prs_end_q;
    bad_v    = 1'b0;
    prs_kind = {SLOTS{UPK_KIND_NONE}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (prs_in_valid && !end_v && !(prs_in_beat == 2'd3 && i == SLOTS - 1)) begin
        if (rem_v != {CD_MSG_LEN_W{1'b0}}) begin
          prs_kind[3*i+:3] = cls_v;
          rem_v = rem_v - 1'b1;
        end else if (prs_in_data[i*CD_SLOT_W+:8] == CD_OP_NONE) begin
          end_v = 1'b1;
        end else if (!hdr_known[i]) begin
          end_v = 1'b1;
          bad_v = 1'b1;
        end else begin
          prs_kind[3*i+:3] = hdr_kind[3*i+:3];
          rem_v = hdr_len[7*i+:7] - 1'b1;
          cls_v = hdr_kind[3*i+:3];
        end
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      prs_rem_q <= {CD_MSG_LEN_W{1'b0}};
      prs_cls_q <= UPK_KIND_NONE;
      prs_end_q <= 1'b0;
    end else if (prs_init) begin
      prs_rem_q <= {CD_MSG_LEN_W{1'b0}};
      prs_cls_q <= UPK_KIND_NONE;
      prs_end_q <= 1'b0;
    end else if (prs_in_valid) begin
      prs_rem_q <= rem_v;
      prs_cls_q <= cls_v;
      prs_end_q <= end_v;
    end
  end

  assign prs_idle = (prs_rem_q == {CD_MSG_LEN_W{1'b0}});

  // Staging rows
  reg  [     CLASSES*ROW_W-1:0] prs_stg_q;
  reg  [CLASSES*UPK_FILL_W-1:0] prs_fill_q;
  reg  [  CLASSES*CD_CRD_W-1:0] prs_started_q;
  reg  [           CLASSES-1:0] prs_dead_q;

  wire [     CLASSES*ROW_W-1:0] row_full;
  wire [     CLASSES*ROW_W-1:0] row_next;
  wire [CLASSES*UPK_FILL_W-1:0] fill_next;
  wire [           CLASSES-1:0] row_push;
  wire [           CLASSES-1:0] row_start;
  wire [           CLASSES-1:0] row_take;
  wire [           CLASSES-1:0] row_drop;

  genvar gc;
  generate
    for (gc = 0; gc < CLASSES; gc = gc + 1) begin : g_cls
      reg  [            SLOTS-1:0] mask;
      reg  [                  2:0] count;
      reg  [          3*SLOTS-1:0] pos;
      reg  [2*SLOTS*CD_SLOT_W-1:0] merged;
      wire [       UPK_FILL_W-1:0] fill = prs_fill_q[gc*UPK_FILL_W+:UPK_FILL_W];
      wire [                  2:0] total = {1'b0, fill} + count;
      wire [         CD_CRD_W-1:0] started = prs_started_q[gc*CD_CRD_W+:CD_CRD_W];
      wire [         CD_CRD_W-1:0] limit = prs_limit[gc*CD_CRD_W+:CD_CRD_W];

      // Place this class's slots after the staged ones
      always @(*) begin
        count = 3'd0;
        pos   = {3 * SLOTS{1'b0}};
        for (i = 0; i < SLOTS; i = i + 1) begin
          mask[i] = (prs_kind[3*i+:3] == gc);
          pos[3*i+:3] = {1'b0, fill} + count;
          if (mask[i]) begin
            count = count + 3'd1;
          end
        end
        merged = {2 * SLOTS * CD_SLOT_W{1'b0}};
        merged[ROW_W-1:0] = prs_stg_q[gc*ROW_W+:ROW_W];
        for (p = 0; p < 2 * SLOTS; p = p + 1) begin
          for (i = 0; i < SLOTS; i = i + 1) begin
            if (mask[i] && pos[3*i+:3] == p[2:0]) begin
              merged[p*CD_SLOT_W+:CD_SLOT_W] = prs_in_data[i*CD_SLOT_W+:CD_SLOT_W];
            end
          end
        end
      end

      assign row_take[gc] = (count != 3'd0);
      assign row_start[gc] = row_take[gc] && (fill == 2'd0 || total > 3'd4);

      // Arrivals beyond the grant kill the class until the next link init
      assign row_drop[gc] = row_take[gc] && (prs_dead_q[gc] || (row_start[gc] && started == limit));
      assign row_push[gc] = !row_drop[gc] && total[2];
      assign row_full[gc*ROW_W+:ROW_W] = merged[ROW_W-1:0];
      assign row_next[gc*ROW_W+:ROW_W] = total[2] ? merged[2*ROW_W-1:ROW_W] : merged[ROW_W-1:0];
      assign fill_next[gc*UPK_FILL_W+:UPK_FILL_W] = total[1:0];
    end
  endgenerate

  always @(posedge lclk) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      if (row_take[c] && !row_drop[c]) begin
        prs_stg_q[c*ROW_W+:ROW_W] <= row_next[c*ROW_W+:ROW_W];
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      prs_fill_q    <= {CLASSES * UPK_FILL_W{1'b0}};
      prs_started_q <= {CLASSES * CD_CRD_W{1'b0}};
      prs_dead_q    <= {CLASSES{1'b0}};
    end else if (prs_init) begin
      prs_fill_q    <= {CLASSES * UPK_FILL_W{1'b0}};
      prs_started_q <= {CLASSES * CD_CRD_W{1'b0}};
      prs_dead_q    <= {CLASSES{1'b0}};
    end else begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        if (row_take[c] && !row_drop[c]) begin
          prs_fill_q[c*UPK_FILL_W+:UPK_FILL_W] <= fill_next[c*UPK_FILL_W+:UPK_FILL_W];
        end
        if (row_start[c] && !row_drop[c]) begin
          prs_started_q[c*CD_CRD_W+:CD_CRD_W] <= prs_started_q[c*CD_CRD_W+:CD_CRD_W] + 1'b1;
        end
      end
      prs_dead_q <= prs_dead_q | row_drop;
    end
  end

  assign prs_stg_data = prs_stg_q;
  assign prs_stg_fill = prs_fill_q;

  // Write queue of full rows, up to four pushes a cycle in class order
  reg [         ROW_W-1:0] wq_data_q   [0:UPK_WQ_DEPTH-1];
  reg [               2:0] wq_cls_q    [0:UPK_WQ_DEPTH-1];
  reg [    UPK_WQ_PTR_W:0] wq_wr_ptr_q;
  reg [    UPK_WQ_PTR_W:0] wq_rd_ptr_q;
  reg [CLASSES*PEND_W-1:0] wq_pend_q;

  reg [    UPK_WQ_PTR_W:0] wq_rank     [     0:CLASSES-1];
  reg [    UPK_WQ_PTR_W:0] wq_pushes;

  always @(*) begin
    wq_pushes = {(UPK_WQ_PTR_W + 1) {1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      wq_rank[c] = wq_wr_ptr_q + wq_pushes;
      if (row_push[c]) begin
        wq_pushes = wq_pushes + 1'b1;
      end
    end
  end

  always @(posedge lclk) begin
    for (e = 0; e < UPK_WQ_DEPTH; e = e + 1) begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        if (row_push[c] && wq_rank[c][UPK_WQ_PTR_W-1:0] == e[UPK_WQ_PTR_W-1:0]) begin
          wq_data_q[e] <= row_full[c*ROW_W+:ROW_W];
          wq_cls_q[e]  <= c[2:0];
        end
      end
    end
  end

  assign prs_wq_valid = (wq_wr_ptr_q != wq_rd_ptr_q);
  assign prs_wq_data  = wq_data_q[wq_rd_ptr_q[UPK_WQ_PTR_W-1:0]];
  assign prs_wq_class = wq_cls_q[wq_rd_ptr_q[UPK_WQ_PTR_W-1:0]];

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wq_wr_ptr_q <= {(UPK_WQ_PTR_W + 1) {1'b0}};
      wq_rd_ptr_q <= {(UPK_WQ_PTR_W + 1) {1'b0}};
      wq_pend_q   <= {CLASSES * PEND_W{1'b0}};
    end else if (prs_init) begin
      wq_wr_ptr_q <= {(UPK_WQ_PTR_W + 1) {1'b0}};
      wq_rd_ptr_q <= {(UPK_WQ_PTR_W + 1) {1'b0}};
      wq_pend_q   <= {CLASSES * PEND_W{1'b0}};
    end else begin
      wq_wr_ptr_q <= wq_wr_ptr_q + wq_pushes;
      if (prs_wq_pop && prs_wq_valid) begin
        wq_rd_ptr_q <= wq_rd_ptr_q + 1'b1;
      end
      for (c = 0; c < CLASSES; c = c + 1) begin
        wq_pend_q[c*PEND_W+:PEND_W] <= wq_pend_q[c*PEND_W+:PEND_W]
            + {{(PEND_W - 1) {1'b0}}, row_push[c]}
            - {{(PEND_W - 1) {1'b0}}, prs_wq_pop && prs_wq_valid && prs_wq_class == c[2:0]};
      end
    end
  end

  generate
    for (gc = 0; gc < CLASSES; gc = gc + 1) begin : g_pend
      assign prs_pend_zero[gc] = (wq_pend_q[gc*PEND_W+:PEND_W] == {PEND_W{1'b0}});
    end
  endgenerate

  // Oldest queued row of each class, for a reader whose head row is still here
  reg [UPK_WQ_PTR_W-1:0] age_ptr;
  reg [CLASSES-1:0] age_found;

  always @(*) begin
    prs_wq_oldest = {CLASSES * ROW_W{1'b0}};
    age_found = {CLASSES{1'b0}};
    for (e = 0; e < UPK_WQ_DEPTH; e = e + 1) begin
      age_ptr = wq_rd_ptr_q[UPK_WQ_PTR_W-1:0] + e[UPK_WQ_PTR_W-1:0];
      for (c = 0; c < CLASSES; c = c + 1) begin
        if (!age_found[c] && wq_cls_q[age_ptr] == c[2:0]) begin
          age_found[c] = 1'b1;
          prs_wq_oldest[c*ROW_W+:ROW_W] = wq_data_q[age_ptr];
        end
      end
    end
  end

  // B slots go straight to the B queue
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_b
      assign prs_b_valid[gs] = (prs_kind[3*gs+:3] == UPK_KIND_B);
    end
  endgenerate

  // Credit releases of one beat are summed into one LM
  reg [CLASSES*CD_CRD_W-1:0] lm_sum;
  reg                        lm_any;

  always @(*) begin
    lm_sum = {CLASSES * CD_CRD_W{1'b0}};
    lm_any = 1'b0;
    c = 0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (prs_kind[3*i+:3] == UPK_KIND_LM &&
          prs_in_data[i*CD_SLOT_W+CD_LM_SUB_LSB+:8] == CD_LM_CRD_RELEASE) begin
        lm_any = 1'b1;
        for (c = 0; c < CLASSES; c = c + 1) begin
          lm_sum[c*CD_CRD_W+:CD_CRD_W] = lm_sum[c*CD_CRD_W+:CD_CRD_W]
              + prs_in_data[i*CD_SLOT_W+CD_LM_REL_LSB+c*CD_CRD_W+:CD_CRD_W];
        end
      end
    end
  end

  // Width LM; the sender puts at most one in a flit, the last one of a beat wins
  reg       wlm_any;
  reg [1:0] wlm_width;
  reg [7:0] wlm_epoch;

  always @(*) begin
    wlm_any   = 1'b0;
    wlm_width = 2'd0;
    wlm_epoch = 8'd0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (prs_kind[3*i+:3] == UPK_KIND_LM &&
          prs_in_data[i*CD_SLOT_W+CD_LM_SUB_LSB+:8] == CD_LM_WIDTH) begin
        wlm_any   = 1'b1;
        wlm_width = prs_in_data[i*CD_SLOT_W+CD_LM_WIDTH_LSB+:2];
        wlm_epoch = prs_in_data[i*CD_SLOT_W+CD_LM_EPOCH_LSB+:8];
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      prs_wlm_valid <= 1'b0;
      prs_wlm_width <= 2'd0;
      prs_wlm_epoch <= 8'd0;
    end else begin
      prs_wlm_valid <= wlm_any && !prs_init;
      if (wlm_any) begin
        prs_wlm_width <= wlm_width;
        prs_wlm_epoch <= wlm_epoch;
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      prs_lm_valid <= 1'b0;
      prs_lm_data  <= {CD_SLOT_W{1'b0}};
      prs_err      <= 1'b0;
    end else begin
      prs_lm_valid <= lm_any && !prs_init;
      prs_lm_data <= {
        {(CD_SLOT_W - CD_LM_REL_LSB - CLASSES * CD_CRD_W) {1'b0}},
        lm_sum,
        CD_LM_CRD_RELEASE,
        CD_OP_LM
      };
      prs_err <= (bad_v || (|row_drop)) && !prs_init;
    end
  end

endmodule
