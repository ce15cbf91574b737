// Flit payload parser with per-class staging rows. The beat from cd_rtx is
// registered with a header decode of each of its four slots, and in the next
// cycle the slots are walked to find the message each belongs to and placed
// at the end of their class's staging row. A full row goes into a small write
// queue for the receive SRAM, and B slots and credit-release LMs leave here.

module cd_upk_prs (
    input  wire          lclk,
    input  wire          lrst_n,
    input  wire          prs_init,
    input  wire          prs_fec_on,
    input  wire          prs_in_valid,
    input  wire [ 511:0] prs_in_data,
    input  wire [   1:0] prs_in_beat,
    input  wire [  39:0] prs_limit,
    output wire [2559:0] prs_stg_data,
    output wire [   9:0] prs_stg_fill,
    output wire [   4:0] prs_pend_zero,
    output wire          prs_wq_valid,
    output wire [   2:0] prs_wq_class,
    output wire [ 511:0] prs_wq_data,
    input  wire          prs_wq_pop,
    output reg  [   3:0] prs_b_valid,
    output reg  [ 327:0] prs_b_data,
    output reg           prs_lm_valid,
    output reg  [ 127:0] prs_lm_data,
    output reg           prs_wlm_valid,
    output reg  [   1:0] prs_wlm_width,
    output reg  [   7:0] prs_wlm_epoch,
    output reg           prs_err,
    output reg           prs_over,
    output wire          prs_idle
);

  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"
  `include "cd_upk_defs.vh"

  localparam integer SLOTS = CD_SLOTS_PER_BEAT;
  localparam integer CLASSES = CD_NUM_CLASSES;
  localparam integer ROW_W = CD_BEAT_W;
  localparam integer PEND_W = UPK_WQ_PTR_W + 1;
  localparam integer LEN_W = CD_MSG_LEN_W;
  localparam integer B_W = UPK_BQ_SLOT_W;

  integer i;
  integer j;
  integer p;
  integer c;
  integer e;

  // Header decode of every slot position
  wire [SLOTS-1:0] hdr_known;
  wire [3*SLOTS-1:0] hdr_kind;
  wire [LEN_W*SLOTS-1:0] hdr_len;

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
          .hdr_len  (hdr_len[gs*LEN_W+:LEN_W]),
          .hdr_nrsp (nrsp_unused)
      );
    end
  endgenerate

  // Input register with the decode
  reg                   in_valid_q;
  reg [            1:0] in_beat_q;
  reg [            2:0] in_usable_q;
  reg [      ROW_W-1:0] in_data_q;
  reg [      SLOTS-1:0] in_known_q;
  reg [      SLOTS-1:0] in_zero_q;
  reg [    3*SLOTS-1:0] in_kind_q;
  reg [LEN_W*SLOTS-1:0] in_len_q;

  reg [      SLOTS-1:0] in_zero;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      in_zero[i] = (prs_in_data[i*CD_SLOT_W+:8] == CD_OP_NONE);
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      in_valid_q  <= 1'b0;
      in_beat_q   <= 2'd0;
      in_usable_q <= 3'd4;
    end else begin
      in_valid_q <= prs_in_valid && !prs_init;
      if (prs_in_valid) begin
        in_beat_q   <= prs_in_beat;
        in_usable_q <= (prs_in_beat != 2'd3) ? 3'd4 : prs_fec_on ? 3'd2 : 3'd3;
      end
    end
  end

  // Data needs no enable, because stage 2 looks at it only behind a valid beat
  always @(posedge lclk) begin
    in_data_q  <= prs_in_data;
    in_known_q <= hdr_known;
    in_zero_q  <= in_zero;
    in_kind_q  <= hdr_kind;
    in_len_q   <= hdr_len;
  end

  // A beat in stage 2 during a link init is cleared with the state it would
  // update, so the init input need not gate it here
  wire               beat_valid = in_valid_q;

  // Parse state carried between beats and flits
  reg  [  LEN_W-1:0] prs_rem_q;
  reg  [        2:0] prs_cls_q;
  reg                prs_end_q;

  // Walk the slots. A slot is a header when the previous message ends just
  // before it, so the header positions follow from the carried count and the
  // lengths decoded in the input register, without a count per slot. With
  // FEC on the packer leaves slot 14 empty, so beat 3 carries two slots.
  // The count is taken with the beat, which keeps the FEC mode input off the
  // slot walk. That mode changes only while no lane is in data mode.
  wire [        2:0] usable = in_usable_q;
  wire               end_in = (in_beat_q == 2'd0) ? 1'b0 : prs_end_q;
  wire               rem_big = (prs_rem_q >= {{(LEN_W - 3) {1'b0}}, usable});

  reg  [  SLOTS-1:0] active;
  reg  [  SLOTS-1:0] is_hdr;
  reg  [  SLOTS-1:0] is_stop;
  reg  [  SLOTS-1:0] stopped;
  reg  [        2:0] owner;
  reg  [3*SLOTS-1:0] prs_kind;
  reg  [  LEN_W-1:0] rem_v;
  reg  [        2:0] cls_v;
  reg                end_v;
  reg                bad_v;

  always @(*) begin
    stopped = {SLOTS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      active[i] = beat_valid && !end_in && (i < usable);
      is_hdr[i] = !rem_big && (prs_rem_q[2:0] == i[2:0]);
      for (j = 0; j < i; j = j + 1) begin
        if (is_hdr[j] && !is_stop[j] && in_len_q[j*LEN_W+:LEN_W] == i[LEN_W-1:0] - j[LEN_W-1:0]) begin
          is_hdr[i] = 1'b1;
        end
        if (is_hdr[j] && is_stop[j]) begin
          stopped[i] = 1'b1;
        end
      end
      active[i]  = active[i] && !stopped[i];
      is_hdr[i]  = is_hdr[i] && active[i];
      is_stop[i] = in_zero_q[i] || !in_known_q[i];
    end

    // Kind of every slot: its own header's, or that of the latest header
    owner = prs_cls_q;
    bad_v = 1'b0;
    prs_kind = {SLOTS{UPK_KIND_NONE}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (is_hdr[i] && !is_stop[i]) begin
        owner = in_kind_q[3*i+:3];
      end
      if (active[i] && !(is_hdr[i] && is_stop[i])) begin
        prs_kind[3*i+:3] = owner;
      end
      if (is_hdr[i] && !in_zero_q[i] && !in_known_q[i]) begin
        bad_v = 1'b1;
      end
    end

    // Count carried to the next beat
    rem_v = prs_rem_q;
    cls_v = prs_cls_q;
    end_v = end_in;
    if (beat_valid && !end_in) begin
      rem_v = prs_rem_q - {{(LEN_W - 3) {1'b0}}, usable};
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (is_hdr[i] && is_stop[i]) begin
          rem_v = {LEN_W{1'b0}};
          end_v = 1'b1;
        end else if (is_hdr[i]) begin
          rem_v = in_len_q[i*LEN_W+:LEN_W] - {{(LEN_W - 3) {1'b0}}, usable} + i[LEN_W-1:0];
          cls_v = in_kind_q[3*i+:3];
        end
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      prs_rem_q <= {LEN_W{1'b0}};
      prs_cls_q <= UPK_KIND_NONE;
      prs_end_q <= 1'b0;
    end else if (prs_init) begin
      prs_rem_q <= {LEN_W{1'b0}};
      prs_cls_q <= UPK_KIND_NONE;
      prs_end_q <= 1'b0;
    end else if (beat_valid) begin
      prs_rem_q <= rem_v;
      prs_cls_q <= cls_v;
      prs_end_q <= end_v;
    end
  end

  // Staging rows. A row leaves as soon as its fourth slot arrives, so lane 3
  // never holds a slot across a cycle and has no register.
  localparam integer STG_W = (SLOTS - 1) * CD_SLOT_W;

  reg  [     CLASSES*STG_W-1:0] prs_stg_q;
  wire [     CLASSES*ROW_W-1:0] stg_rows;
  reg  [CLASSES*UPK_FILL_W-1:0] prs_fill_q;
  reg  [CLASSES*UPK_FILL_W-1:0] prs_fill_port_n_q;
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
      reg  [     SLOTS-1:0] mask;
      reg  [           2:0] count;
      reg  [   2*SLOTS-1:0] lane;
      reg  [     SLOTS-1:0] hit;
      reg  [     ROW_W-1:0] placed;
      reg  [     ROW_W-1:0] full;
      wire [UPK_FILL_W-1:0] fill = prs_fill_q[gc*UPK_FILL_W+:UPK_FILL_W];
      wire [           2:0] total = {1'b0, fill} + count;
      wire [  CD_CRD_W-1:0] started = prs_started_q[gc*CD_CRD_W+:CD_CRD_W];
      wire [  CD_CRD_W-1:0] limit = prs_limit[gc*CD_CRD_W+:CD_CRD_W];

      // The k-th slot of this class goes to lane (fill + k) mod 4, into the
      // staging row or, past lane 3, the row after it
      always @(*) begin
        count = 3'd0;
        for (i = 0; i < SLOTS; i = i + 1) begin
          mask[i] = (prs_kind[3*i+:3] == gc);
          lane[2*i+:2] = fill + count[1:0];
          if (mask[i]) begin
            count = count + 3'd1;
          end
        end
        hit = {SLOTS{1'b0}};
        for (p = 0; p < SLOTS; p = p + 1) begin
          for (i = 0; i < SLOTS; i = i + 1) begin
            if (mask[i] && lane[2*i+:2] == p[1:0]) begin
              hit[p] = 1'b1;
            end
          end
        end
      end

      // The full row and the next staging row as one-hot AND-OR terms of the
      // staged slot and the four new ones, which a dropped beat leaves alone
      reg lt_fill;
      reg put;

      always @(*) begin
        for (p = 0; p < SLOTS; p = p + 1) begin
          lt_fill = (p < fill);
          full[p*CD_SLOT_W+:CD_SLOT_W] = {CD_SLOT_W{lt_fill}} &
              stg_rows[(gc*ROW_W+p*CD_SLOT_W)+:CD_SLOT_W];
          placed[p*CD_SLOT_W+:CD_SLOT_W] = {CD_SLOT_W{!hit[p] || row_drop[gc]}} &
              stg_rows[(gc*ROW_W+p*CD_SLOT_W)+:CD_SLOT_W];
          for (i = 0; i < SLOTS; i = i + 1) begin
            put = mask[i] && lane[2*i+:2] == p[1:0];
            full[p*CD_SLOT_W+:CD_SLOT_W] = full[p*CD_SLOT_W+:CD_SLOT_W] |
                ({CD_SLOT_W{put && !lt_fill}} & in_data_q[i*CD_SLOT_W+:CD_SLOT_W]);
            placed[p*CD_SLOT_W+:CD_SLOT_W] = placed[p*CD_SLOT_W+:CD_SLOT_W] |
                ({CD_SLOT_W{put && !row_drop[gc]}} & in_data_q[i*CD_SLOT_W+:CD_SLOT_W]);
          end
        end
      end

      assign row_take[gc] = (count != 3'd0);
      assign row_start[gc] = row_take[gc] && (fill == 2'd0 || total > 3'd4);

      // Arrivals beyond the grant kill the class until the next link init
      assign row_drop[gc] = row_take[gc] && (prs_dead_q[gc] || (row_start[gc] && started == limit));
      assign row_push[gc] = !row_drop[gc] && total[2];
      assign row_full[gc*ROW_W+:ROW_W] = full;
      assign row_next[gc*ROW_W+:ROW_W] = placed;
      assign stg_rows[gc*ROW_W+:ROW_W] = {{CD_SLOT_W{1'b0}}, prs_stg_q[gc*STG_W+:STG_W]};
      assign fill_next[gc*UPK_FILL_W+:UPK_FILL_W] = total[1:0];
    end
  endgenerate

  // Lanes left unwritten keep old slots, which no reader takes
  always @(posedge lclk) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      prs_stg_q[c*STG_W+:STG_W] <= row_next[c*ROW_W+:STG_W];
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      prs_fill_q        <= {CLASSES * UPK_FILL_W{1'b0}};
      prs_fill_port_n_q <= {CLASSES * UPK_FILL_W{1'b1}};
      prs_started_q     <= {CLASSES * CD_CRD_W{1'b0}};
      prs_dead_q        <= {CLASSES{1'b0}};
    end else if (prs_init) begin
      prs_fill_q        <= {CLASSES * UPK_FILL_W{1'b0}};
      prs_fill_port_n_q <= {CLASSES * UPK_FILL_W{1'b1}};
      prs_started_q     <= {CLASSES * CD_CRD_W{1'b0}};
      prs_dead_q        <= {CLASSES{1'b0}};
    end else begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        if (row_take[c] && !row_drop[c]) begin
          prs_fill_q[c*UPK_FILL_W+:UPK_FILL_W] <= fill_next[c*UPK_FILL_W+:UPK_FILL_W];
          prs_fill_port_n_q[c*UPK_FILL_W+:UPK_FILL_W] <= ~fill_next[c*UPK_FILL_W+:UPK_FILL_W];
        end
        if (row_start[c] && !row_drop[c]) begin
          prs_started_q[c*CD_CRD_W+:CD_CRD_W] <= prs_started_q[c*CD_CRD_W+:CD_CRD_W] + 1'b1;
        end
      end
      prs_dead_q <= prs_dead_q | row_drop;
    end
  end

  // The buffer takes the fill from a copy of its own, because the fanout of
  // prs_fill_q into the walk and the row selects makes it late at the port.
  // The copy is kept inverted so that synthesis cannot merge the two.
  assign prs_stg_data = stg_rows;
  assign prs_stg_fill = ~prs_fill_port_n_q;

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

  // Entries as one-hot AND-OR terms of the pushed rows and their own value
  reg [UPK_WQ_DEPTH*ROW_W-1:0] wq_next;
  reg [    UPK_WQ_DEPTH*3-1:0] wq_cls_next;
  reg                          wq_keep;
  reg                          wq_put;
  reg                          wq_at_head;
  reg [             ROW_W-1:0] wq_head;
  reg [                   2:0] wq_head_cls;

  always @(*) begin
    for (e = 0; e < UPK_WQ_DEPTH; e = e + 1) begin
      wq_keep = 1'b1;
      for (c = 0; c < CLASSES; c = c + 1) begin
        if (row_push[c] && wq_rank[c][UPK_WQ_PTR_W-1:0] == e[UPK_WQ_PTR_W-1:0]) begin
          wq_keep = 1'b0;
        end
      end
      wq_next[e*ROW_W+:ROW_W] = {ROW_W{wq_keep}} & wq_data_q[e];
      wq_cls_next[e*3+:3] = {3{wq_keep}} & wq_cls_q[e];
      for (c = 0; c < CLASSES; c = c + 1) begin
        wq_put = row_push[c] && wq_rank[c][UPK_WQ_PTR_W-1:0] == e[UPK_WQ_PTR_W-1:0];
        wq_next[e*ROW_W+:ROW_W] = wq_next[e*ROW_W+:ROW_W] |
            ({ROW_W{wq_put}} & row_full[c*ROW_W+:ROW_W]);
        wq_cls_next[e*3+:3] = wq_cls_next[e*3+:3] | ({3{wq_put}} & c[2:0]);
      end
    end
  end

  always @(posedge lclk) begin
    for (e = 0; e < UPK_WQ_DEPTH; e = e + 1) begin
      wq_data_q[e] <= wq_next[e*ROW_W+:ROW_W];
      wq_cls_q[e]  <= wq_cls_next[e*3+:3];
    end
  end

  always @(*) begin
    wq_head = {ROW_W{1'b0}};
    wq_head_cls = 3'd0;
    for (e = 0; e < UPK_WQ_DEPTH; e = e + 1) begin
      wq_at_head = (wq_rd_ptr_q[UPK_WQ_PTR_W-1:0] == e[UPK_WQ_PTR_W-1:0]);
      wq_head = wq_head | ({ROW_W{wq_at_head}} & wq_data_q[e]);
      wq_head_cls = wq_head_cls | ({3{wq_at_head}} & wq_cls_q[e]);
    end
  end

  assign prs_wq_valid = (wq_wr_ptr_q != wq_rd_ptr_q);
  assign prs_wq_data  = wq_head;
  assign prs_wq_class = wq_head_cls;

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

  // B slots go to the B queue a cycle later
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      prs_b_valid <= {SLOTS{1'b0}};
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        prs_b_valid[i] <= (prs_kind[3*i+:3] == UPK_KIND_B) && !prs_init;
      end
    end
  end

  always @(posedge lclk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      prs_b_data[i*B_W+:B_W] <= in_data_q[i*CD_SLOT_W+CD_B_NRSP_LSB+:B_W];
    end
  end

  // Credit releases of one beat are summed into one LM
  reg [CLASSES*CD_CRD_W-1:0] lm_sum;
  reg                        lm_any;

  always @(*) begin
    lm_sum = {CLASSES * CD_CRD_W{1'b0}};
    lm_any = 1'b0;
    c = 0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (prs_kind[3*i+:3] == UPK_KIND_LM &&
          in_data_q[i*CD_SLOT_W+CD_LM_SUB_LSB+:8] == CD_LM_CRD_RELEASE) begin
        lm_any = 1'b1;
        for (c = 0; c < CLASSES; c = c + 1) begin
          lm_sum[c*CD_CRD_W+:CD_CRD_W] = lm_sum[c*CD_CRD_W+:CD_CRD_W]
              + in_data_q[i*CD_SLOT_W+CD_LM_REL_LSB+c*CD_CRD_W+:CD_CRD_W];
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
          in_data_q[i*CD_SLOT_W+CD_LM_SUB_LSB+:8] == CD_LM_WIDTH) begin
        wlm_any   = 1'b1;
        wlm_width = in_data_q[i*CD_SLOT_W+CD_LM_WIDTH_LSB+:2];
        wlm_epoch = in_data_q[i*CD_SLOT_W+CD_LM_EPOCH_LSB+:8];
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
      prs_over     <= 1'b0;
    end else begin
      prs_lm_valid <= lm_any && !prs_init;
      prs_lm_data <= {
        {(CD_SLOT_W - CD_LM_REL_LSB - CLASSES * CD_CRD_W) {1'b0}},
        lm_sum,
        CD_LM_CRD_RELEASE,
        CD_OP_LM
      };
      prs_err <= bad_v && !prs_init;
      prs_over <= (|(row_drop & ~prs_dead_q)) && !prs_init;
    end
  end

  assign prs_idle = (prs_rem_q == {LEN_W{1'b0}}) && !in_valid_q && (prs_b_valid == {SLOTS{1'b0}});

endmodule
