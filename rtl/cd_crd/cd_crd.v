// Credit counters for both directions. As a sender we track the cumulative
// rows granted by the partner and the slots we used, and keep the difference
// in a register, whose next value cd_pck checks a cycle ahead. As a receiver we
// advertise a cumulative row grant per class, re-grant every freed row, lend
// pool rows to classes the partner reports starved, and take released rows back.

module cd_crd (
    lclk,
    lrst_n,
    pck_crd_use_valid,
    pck_crd_use_class,
    pck_crd_use_slots,
    pck_crd_starved,
    pck_crd_busy,
    crd_pck_avail,
    crd_pck_avail_next,
    crd_pck_lm_valid,
    crd_pck_lm_data,
    pck_crd_lm_ready,
    upk_crd_row_free,
    upk_crd_lm_valid,
    upk_crd_lm_data,
    crd_upk_limit,
    crd_rtx_credits,
    crd_rtx_starved,
    crd_rtx_reclaim,
    crd_rtx_owed,
    rtx_crd_hdr_sent,
    rtx_crd_hdr_valid,
    rtx_crd_credits,
    rtx_crd_starved,
    rtx_crd_reclaim,
    trn_link_init,
    cfg_crd_alloc,
    cfg_pool_cap,
    cfg_crd_poll,
    cfg_ack_coalesce,
    crd_pwr_idle
);

  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"

  localparam integer NC = CD_NUM_CLASSES;
  localparam integer ROW_SUM_W = 11;
  localparam integer POLL_W = 16;
  localparam integer COALESCE_W = 8;

  // Largest message of each class, RD to RAW
  localparam [NC*CD_CRD_W-1:0] LARGEST_ROWS = CD_LARGEST_ROWS;

  // One head row per class stays out of the pool
  localparam integer POOL_ROWS = CD_RX_ROWS - CD_NUM_CLASSES;

  input wire lclk;
  input wire lrst_n;
  input wire pck_crd_use_valid;
  input wire [CD_CLASS_W-1:0] pck_crd_use_class;
  input wire [CD_MSG_LEN_W-1:0] pck_crd_use_slots;
  input wire [NC-1:0] pck_crd_starved;
  input wire [NC-1:0] pck_crd_busy;
  output wire [NC*CD_CRD_SLOT_W-1:0] crd_pck_avail;
  output reg [NC*CD_CRD_SLOT_W-1:0] crd_pck_avail_next;
  output reg crd_pck_lm_valid;
  output reg [CD_SLOT_W-1:0] crd_pck_lm_data;
  input wire pck_crd_lm_ready;
  input wire [NC-1:0] upk_crd_row_free;
  input wire upk_crd_lm_valid;
  input wire [CD_SLOT_W-1:0] upk_crd_lm_data;
  output wire [NC*CD_CRD_W-1:0] crd_upk_limit;
  output wire [NC*CD_CRD_W-1:0] crd_rtx_credits;
  output wire [NC-1:0] crd_rtx_starved;
  output reg crd_rtx_reclaim;
  output reg crd_rtx_owed;
  input wire rtx_crd_hdr_sent;
  input wire rtx_crd_hdr_valid;
  input wire [NC*CD_CRD_W-1:0] rtx_crd_credits;
  input wire [NC-1:0] rtx_crd_starved;
  input wire rtx_crd_reclaim;
  input wire trn_link_init;
  input wire [NC*CD_CRD_W-1:0] cfg_crd_alloc;
  input wire [CD_CRD_W-1:0] cfg_pool_cap;
  input wire [POLL_W-1:0] cfg_crd_poll;
  input wire [COALESCE_W-1:0] cfg_ack_coalesce;
  output reg crd_pwr_idle;

  // Sender side, per class
  reg     [     NC*CD_CRD_W-1:0] crd_tx_grant;
  reg     [NC*CD_CRD_SLOT_W-1:0] crd_tx_used;
  reg     [NC*CD_CRD_SLOT_W-1:0] crd_tx_avail;
  reg                            crd_reclaim_req;
  reg     [     NC*CD_CRD_W-1:0] crd_tx_alloc;

  // Receiver side, per class
  reg     [     NC*CD_CRD_W-1:0] crd_rx_grant;
  reg     [     NC*CD_CRD_W-1:0] crd_rx_adv;
  reg     [     NC*CD_CRD_W-1:0] crd_rx_lent;
  reg     [     NC*CD_CRD_W-1:0] crd_rx_skip;
  reg     [              NC-1:0] crd_rx_lend_req;
  reg     [        CD_CRD_W-1:0] crd_rx_pool;
  reg                            crd_rx_answer;
  reg     [          POLL_W-1:0] crd_wait_cnt;
  reg                            crd_wait_due;
  reg     [      COALESCE_W-1:0] crd_coal_cnt;
  reg                            crd_coal_due;

  reg     [     NC*CD_CRD_W-1:0] crd_tx_grant_next;
  reg     [NC*CD_CRD_SLOT_W-1:0] crd_tx_used_next;
  reg     [NC*CD_CRD_SLOT_W-1:0] crd_tx_avail_next;
  reg     [     NC*CD_CRD_W-1:0] crd_release;
  reg                            crd_release_any;
  reg     [     NC*CD_CRD_W-1:0] crd_rx_grant_next;
  reg     [     NC*CD_CRD_W-1:0] crd_rx_lent_next;
  reg     [     NC*CD_CRD_W-1:0] crd_rx_skip_next;
  reg     [        CD_CRD_W-1:0] crd_rx_pool_next;
  reg     [              NC-1:0] crd_lend_ok;
  reg     [              NC-1:0] crd_lend_pick;
  reg     [        CD_CRD_W-1:0] crd_lend_amt;
  reg     [       ROW_SUM_W-1:0] crd_taken_sum;
  reg     [       ROW_SUM_W-1:0] crd_alloc_sum;
  reg     [        CD_CRD_W-1:0] crd_pool_init;
  reg     [              NC-1:0] crd_owed_big;
  reg     [              NC-1:0] crd_owed_any;
  reg     [              NC-1:0] crd_lend_req_next;

  reg     [        CD_CRD_W-1:0] tx_delta;
  reg     [   CD_CRD_SLOT_W-1:0] tx_use;
  reg     [   CD_CRD_SLOT_W-1:0] tx_avail;
  reg     [        CD_CRD_W-1:0] tx_avail_rows;
  reg     [        CD_CRD_W-1:0] tx_alloc;
  reg                            tx_release;
  reg     [        CD_CRD_W-1:0] rx_lent;
  reg     [        CD_CRD_W-1:0] rx_room;
  reg     [        CD_CRD_W-1:0] rx_release;
  reg     [        CD_CRD_W-1:0] rx_taken;
  reg     [        CD_CRD_W-1:0] rx_lend;
  reg     [        CD_CRD_W-1:0] rx_owed;
  reg     [      CD_CLASS_W-1:0] cls_id;
  reg                            crd_lm_release;
  integer                        cls;

  wire                           crd_lm_take;
  wire                           crd_starved_any;

  assign crd_pck_avail   = crd_tx_avail;
  assign crd_rtx_credits = crd_rx_grant;
  assign crd_rtx_starved = pck_crd_starved;
  assign crd_lm_take     = crd_pck_lm_valid && pck_crd_lm_ready;
  assign crd_starved_any = (pck_crd_starved != {NC{1'b0}});

  // Parser limit, one subtraction per class so that no borrow crosses into
  // the class above
  genvar gl;
  generate
    for (gl = 0; gl < NC; gl = gl + 1) begin : g_limit
      assign crd_upk_limit[gl*CD_CRD_W+:CD_CRD_W] = crd_rx_grant[gl*CD_CRD_W+:CD_CRD_W] -
          crd_rx_skip[gl*CD_CRD_W+:CD_CRD_W];
    end
  endgenerate

  // Sender counters and surplus release
  always @(*) begin
    crd_release     = {NC * CD_CRD_W{1'b0}};
    crd_release_any = 1'b0;
    for (cls = 0; cls < NC; cls = cls + 1) begin
      cls_id = cls[CD_CLASS_W-1:0];
      tx_delta = rtx_crd_hdr_valid ?
          rtx_crd_credits[cls*CD_CRD_W+:CD_CRD_W] - crd_tx_grant[cls*CD_CRD_W+:CD_CRD_W] :
          {CD_CRD_W{1'b0}};
      tx_use = (pck_crd_use_valid && pck_crd_use_class == cls_id) ?
          {{(CD_CRD_SLOT_W - CD_MSG_LEN_W) {1'b0}}, pck_crd_use_slots} : {CD_CRD_SLOT_W{1'b0}};
      tx_avail = crd_tx_avail[cls*CD_CRD_SLOT_W+:CD_CRD_SLOT_W];
      tx_avail_rows = tx_avail[CD_CRD_SLOT_W-1:2];
      tx_alloc = crd_tx_alloc[cls*CD_CRD_W+:CD_CRD_W];

      // Only a class whose source offers nothing gives rows back, so cd_pck can
      // compare a waiting message against next cycle's credits without this charge
      tx_release = crd_reclaim_req && !crd_pck_lm_valid && !pck_crd_starved[cls] &&
          !pck_crd_busy[cls] && (tx_avail_rows > tx_alloc);
      if (tx_release) begin
        crd_release[cls*CD_CRD_W+:CD_CRD_W] = tx_avail_rows - tx_alloc;
        crd_release_any = 1'b1;
      end

      crd_tx_grant_next[cls*CD_CRD_W+:CD_CRD_W] = crd_tx_grant[cls*CD_CRD_W+:CD_CRD_W] + tx_delta;
      crd_tx_used_next[cls*CD_CRD_SLOT_W+:CD_CRD_SLOT_W] =
          crd_tx_used[cls*CD_CRD_SLOT_W+:CD_CRD_SLOT_W] + tx_use +
          {crd_release[cls*CD_CRD_W+:CD_CRD_W], 2'b00};

      // A class that releases keeps exactly its allocation plus its part row,
      // which saves the subtract of the release on the way to cd_pck
      if (tx_release) begin
        crd_pck_avail_next[cls*CD_CRD_SLOT_W+:CD_CRD_SLOT_W] = {tx_alloc, tx_avail[1:0]} +
            {tx_delta, 2'b00};
      end else begin
        crd_pck_avail_next[cls*CD_CRD_SLOT_W+:CD_CRD_SLOT_W] = tx_avail + {tx_delta, 2'b00};
      end
      crd_tx_avail_next[cls*CD_CRD_SLOT_W+:CD_CRD_SLOT_W] =
          crd_pck_avail_next[cls*CD_CRD_SLOT_W+:CD_CRD_SLOT_W] - tx_use;
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      crd_tx_grant     <= {NC * CD_CRD_W{1'b0}};
      crd_tx_used      <= {NC * CD_CRD_SLOT_W{1'b0}};
      crd_tx_avail     <= {NC * CD_CRD_SLOT_W{1'b0}};
      crd_reclaim_req  <= 1'b0;
      crd_pck_lm_valid <= 1'b0;
    end else if (trn_link_init) begin
      crd_tx_grant     <= {NC * CD_CRD_W{1'b0}};
      crd_tx_used      <= {NC * CD_CRD_SLOT_W{1'b0}};
      crd_tx_avail     <= {NC * CD_CRD_SLOT_W{1'b0}};
      crd_reclaim_req  <= 1'b0;
      crd_pck_lm_valid <= 1'b0;
    end else begin
      crd_tx_grant <= crd_tx_grant_next;
      crd_tx_used  <= crd_tx_used_next;
      crd_tx_avail <= crd_tx_avail_next;
      if (rtx_crd_hdr_valid && rtx_crd_reclaim) begin
        crd_reclaim_req <= 1'b1;
      end else if (!crd_pck_lm_valid) begin
        crd_reclaim_req <= 1'b0;
      end
      if (crd_release_any) begin
        crd_pck_lm_valid <= 1'b1;
      end else if (crd_lm_take) begin
        crd_pck_lm_valid <= 1'b0;
      end
    end
  end

  // The release compare uses a registered copy of the allocation, because it
  // sits on the path to cd_pck. The configuration does not change while the
  // link is up.
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      crd_tx_alloc <= {NC * CD_CRD_W{1'b0}};
    end else begin
      crd_tx_alloc <= cfg_crd_alloc;
    end
  end

  // Credit release message
  always @(posedge lclk) begin
    if (crd_release_any) begin
      crd_pck_lm_data <= {CD_SLOT_W{1'b0}};
      crd_pck_lm_data[7:0] <= CD_OP_LM;
      crd_pck_lm_data[CD_LM_SUB_LSB+:8] <= CD_LM_CRD_RELEASE;
      crd_pck_lm_data[CD_LM_REL_LSB+:NC*CD_CRD_W] <= crd_release;
    end
  end

  // Pool size after the dedicated allocations
  always @(*) begin
    crd_alloc_sum = {ROW_SUM_W{1'b0}};
    for (cls = 0; cls < NC; cls = cls + 1) begin
      crd_alloc_sum = crd_alloc_sum + {{(ROW_SUM_W - CD_CRD_W) {1'b0}},
                                       cfg_crd_alloc[cls*CD_CRD_W+:CD_CRD_W]};
    end
    if (crd_alloc_sum >= POOL_ROWS[ROW_SUM_W-1:0]) begin
      crd_pool_init = {CD_CRD_W{1'b0}};
    end else begin
      crd_pool_init = POOL_ROWS[CD_CRD_W-1:0] - crd_alloc_sum[CD_CRD_W-1:0];
    end
  end

  // Receiver grants, lending and release
  always @(*) begin
    crd_lm_release = upk_crd_lm_valid && (upk_crd_lm_data[7:0] == CD_OP_LM) &&
        (upk_crd_lm_data[CD_LM_SUB_LSB+:8] == CD_LM_CRD_RELEASE);

    // Lend to the lowest starved class that has room under the cap
    for (cls = 0; cls < NC; cls = cls + 1) begin
      crd_lend_ok[cls] = crd_rx_lend_req[cls] &&
          (crd_rx_lent[cls*CD_CRD_W+:CD_CRD_W] < cfg_pool_cap) &&
          (crd_rx_pool != {CD_CRD_W{1'b0}});
    end
    crd_lend_pick = crd_lend_ok & ~(crd_lend_ok - 1'b1);
    crd_lend_amt  = {CD_CRD_W{1'b0}};
    for (cls = 0; cls < NC; cls = cls + 1) begin
      rx_room = cfg_pool_cap - crd_rx_lent[cls*CD_CRD_W+:CD_CRD_W];
      if (crd_lend_pick[cls]) begin
        crd_lend_amt = (rx_room < crd_rx_pool) ? rx_room : crd_rx_pool;
      end
    end

    crd_taken_sum = {ROW_SUM_W{1'b0}};
    for (cls = 0; cls < NC; cls = cls + 1) begin
      rx_lent = crd_rx_lent[cls*CD_CRD_W+:CD_CRD_W];
      rx_release = crd_lm_release ? upk_crd_lm_data[CD_LM_REL_LSB+cls*CD_CRD_W+:CD_CRD_W] :
          {CD_CRD_W{1'b0}};
      rx_taken = (rx_release < rx_lent) ? rx_release : rx_lent;
      rx_lend = crd_lend_pick[cls] ? crd_lend_amt : {CD_CRD_W{1'b0}};
      crd_taken_sum = crd_taken_sum + {{(ROW_SUM_W - CD_CRD_W) {1'b0}}, rx_taken};

      // Released rows beyond the loan belong to the dedicated allocation, so
      // we grant them again rather than shrink the class below it.
      crd_rx_grant_next[cls*CD_CRD_W+:CD_CRD_W] = crd_rx_grant[cls*CD_CRD_W+:CD_CRD_W] +
          {{(CD_CRD_W - 1) {1'b0}}, upk_crd_row_free[cls]} + rx_lend + (rx_release - rx_taken);
      crd_rx_lent_next[cls*CD_CRD_W+:CD_CRD_W] = rx_lent + rx_lend - rx_taken;

      // The sender counts released rows as used, but they never arrive, so
      // the parser's limit moves back by the same amount.
      crd_rx_skip_next[cls*CD_CRD_W+:CD_CRD_W] = crd_rx_skip[cls*CD_CRD_W+:CD_CRD_W] + rx_release;

      crd_lend_req_next[cls] = crd_rx_lend_req[cls] && !crd_lend_pick[cls] &&
          (crd_rx_lent_next[cls*CD_CRD_W+:CD_CRD_W] < cfg_pool_cap);
      if (rtx_crd_hdr_valid && rtx_crd_starved[cls]) begin
        crd_lend_req_next[cls] = 1'b1;
      end

      rx_owed = crd_rx_grant[cls*CD_CRD_W+:CD_CRD_W] - crd_rx_adv[cls*CD_CRD_W+:CD_CRD_W];
      crd_owed_any[cls] = (rx_owed != {CD_CRD_W{1'b0}});
      crd_owed_big[cls] = (rx_owed >= LARGEST_ROWS[cls*CD_CRD_W+:CD_CRD_W]);
    end
    crd_rx_pool_next = crd_rx_pool - crd_lend_amt + crd_taken_sum[CD_CRD_W-1:0];
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      crd_rx_grant    <= {NC * CD_CRD_W{1'b0}};
      crd_rx_adv      <= {NC * CD_CRD_W{1'b0}};
      crd_rx_lent     <= {NC * CD_CRD_W{1'b0}};
      crd_rx_skip     <= {NC * CD_CRD_W{1'b0}};
      crd_rx_lend_req <= {NC{1'b0}};
      crd_rx_pool     <= {CD_CRD_W{1'b0}};
      crd_rtx_reclaim <= 1'b0;
    end else if (trn_link_init) begin
      crd_rx_grant    <= cfg_crd_alloc;
      crd_rx_adv      <= {NC * CD_CRD_W{1'b0}};
      crd_rx_lent     <= {NC * CD_CRD_W{1'b0}};
      crd_rx_skip     <= {NC * CD_CRD_W{1'b0}};
      crd_rx_lend_req <= {NC{1'b0}};
      crd_rx_pool     <= crd_pool_init;
      crd_rtx_reclaim <= 1'b0;
    end else begin
      crd_rx_grant <= crd_rx_grant_next;
      crd_rx_lent <= crd_rx_lent_next;
      crd_rx_skip <= crd_rx_skip_next;
      crd_rx_lend_req <= crd_lend_req_next;
      crd_rx_pool <= crd_rx_pool_next;
      crd_rtx_reclaim <= (crd_rx_pool_next == {CD_CRD_W{1'b0}}) &&
          (crd_lend_req_next != {NC{1'b0}});
      if (rtx_crd_hdr_sent) begin
        crd_rx_adv <= crd_rx_grant;
      end
    end
  end

  // Updates owed, starved answers, coalescing and the poll timer
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      crd_rx_answer <= 1'b0;
      crd_wait_cnt  <= {POLL_W{1'b0}};
      crd_wait_due  <= 1'b0;
      crd_coal_cnt  <= {COALESCE_W{1'b0}};
      crd_coal_due  <= 1'b0;
      crd_rtx_owed  <= 1'b0;
      crd_pwr_idle  <= 1'b1;
    end else if (trn_link_init) begin
      crd_rx_answer <= 1'b0;
      crd_wait_cnt  <= {POLL_W{1'b0}};
      crd_wait_due  <= 1'b0;
      crd_coal_cnt  <= {COALESCE_W{1'b0}};
      crd_coal_due  <= 1'b0;
      crd_rtx_owed  <= 1'b0;
      crd_pwr_idle  <= 1'b1;
    end else begin
      if (rtx_crd_hdr_sent) begin
        crd_rx_answer <= 1'b0;
      end else if (rtx_crd_hdr_valid && (rtx_crd_starved != {NC{1'b0}})) begin
        crd_rx_answer <= 1'b1;
      end

      if (rtx_crd_hdr_sent || cfg_crd_poll == {POLL_W{1'b0}} ||
          (!crd_starved_any && crd_owed_any == {NC{1'b0}})) begin
        crd_wait_cnt <= {POLL_W{1'b0}};
        crd_wait_due <= 1'b0;
      end else if (crd_wait_cnt >= cfg_crd_poll - 1'b1) begin
        crd_wait_cnt <= {POLL_W{1'b0}};
        crd_wait_due <= 1'b1;
      end else begin
        crd_wait_cnt <= crd_wait_cnt + 1'b1;
      end

      // Small updates wait a few cycles for company, unless a header takes them first
      if (rtx_crd_hdr_sent || crd_owed_any == {NC{1'b0}}) begin
        crd_coal_cnt <= {COALESCE_W{1'b0}};
        crd_coal_due <= 1'b0;
      end else if (crd_coal_cnt >= cfg_ack_coalesce) begin
        crd_coal_due <= 1'b1;
      end else begin
        crd_coal_cnt <= crd_coal_cnt + 1'b1;
      end

      crd_rtx_owed <= !rtx_crd_hdr_sent && ((crd_owed_big != {NC{1'b0}}) || crd_rx_answer ||
          crd_wait_due || crd_coal_due);
      crd_pwr_idle <= (crd_owed_any == {NC{1'b0}}) && !crd_rx_answer && !crd_wait_due &&
          !crd_pck_lm_valid && !crd_reclaim_req;
    end
  end

endmodule
