// Formal harness for cd_crd

`include "cd_fv_defs.svh"

module cd_crd_fv (
    input logic         lclk,
    input logic         lrst_n,
    input logic         trn_link_init,
    input logic [ 39:0] cfg_crd_alloc_in,
    input logic [  7:0] cfg_pool_cap_in,
    input logic [ 15:0] cfg_crd_poll_in,
    input logic         use_valid_in,
    input logic [  2:0] use_class,
    input logic [  6:0] use_slots,
    input logic [  4:0] pck_crd_starved,
    input logic         pck_crd_lm_ready,
    input logic         hdr_valid_in,
    input logic [ 39:0] hdr_credits,
    input logic [  4:0] hdr_starved,
    input logic         hdr_reclaim,
    input logic         rtx_crd_hdr_sent,
    input logic [  4:0] arrive_in,
    input logic [  4:0] row_free_in,
    input logic         upk_lm_valid_in,
    input logic [127:0] upk_lm_data
);

  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"

  localparam int NC = CD_NUM_CLASSES;
  localparam int ROWS = CD_RX_ROWS - CD_NUM_CLASSES;
  localparam logic [39:0] ALLOC_DEFAULT = {
    CD_ALLOC_RAW, CD_ALLOC_ST, CD_ALLOC_RSP, CD_ALLOC_WR, CD_ALLOC_RD
  };

  // Configuration, loaded in reset and held
  logic        [ 39:0] cfg_crd_alloc;
  logic        [  7:0] cfg_pool_cap;
  logic        [ 15:0] cfg_crd_poll;
  logic                cfg_ok;
  int                  cfg_sum;

  logic                use_valid;
  logic                hdr_valid;
  logic        [  4:0] row_free;
  logic                upk_lm_valid;
  logic                upk_lm_release;
  logic                release_fits;
  logic        [  4:0] arrive;

  logic        [ 49:0] crd_pck_avail;
  logic                crd_pck_lm_valid;
  logic        [127:0] crd_pck_lm_data;
  logic        [ 39:0] crd_upk_limit;
  logic        [ 39:0] crd_rtx_credits;
  logic        [  4:0] crd_rtx_starved;
  logic                crd_rtx_reclaim;
  logic                crd_rtx_owed;
  logic                crd_pwr_idle;

  // Sender model
  logic        [ 39:0] sent_grant;
  logic                lm_seen;
  logic                lm_new;
  logic signed [ 12:0] model_avail      [NC];
  logic signed [ 12:0] avail_now        [NC];
  logic signed [ 12:0] avail_next       [NC];
  logic        [  7:0] grant_step       [NC];
  logic                grant_fits;

  // Receiver model
  logic        [  7:0] rx_base          [NC];
  logic        [  7:0] rx_outstanding   [NC];
  logic        [  7:0] rx_busy          [NC];
  logic        [  7:0] rx_unused        [NC];
  logic        [  7:0] rx_prev          [NC];
  logic        [  7:0] rx_skipped       [NC];
  logic                rx_prev_ok;
  logic                linked;
  logic        [  7:0] rx_release       [NC];
  logic        [ 10:0] rx_sum;

`ifdef CD_FV_CFG_DEFAULT
  assign cfg_crd_alloc = ALLOC_DEFAULT;
  assign cfg_pool_cap  = 8'd96;
  assign cfg_crd_poll  = 16'd512;
`else
  always_ff @(posedge lclk) begin
    if (!lrst_n) begin
      cfg_crd_alloc <= cfg_ok ? cfg_crd_alloc_in : ALLOC_DEFAULT;
      cfg_pool_cap  <= cfg_ok ? cfg_pool_cap_in : 8'd96;
      cfg_crd_poll  <= cfg_crd_poll_in;
    end
  end
`endif

  // Documented limits: allocations fit the pool, allocation plus cap below 256
  always_comb begin
    cfg_sum = 0;
    cfg_ok  = 1'b1;
    for (int c = 0; c < NC; c++) begin
      cfg_sum += int'(cfg_crd_alloc_in[c*8+:8]);
      if (int'(cfg_crd_alloc_in[c*8+:8]) + int'(cfg_pool_cap_in) > 255) cfg_ok = 1'b0;
    end
    if (cfg_sum > ROWS) cfg_ok = 1'b0;
  end

  cd_crd u_dut (
      .lclk             (lclk),
      .lrst_n           (lrst_n),
      .pck_crd_use_valid(use_valid),
      .pck_crd_use_class(use_class),
      .pck_crd_use_slots(use_slots),
      .pck_crd_starved  (pck_crd_starved),
      .pck_crd_busy     (use_valid ? 5'(1 << use_class) : 5'b0),
      .crd_pck_avail    (crd_pck_avail),
      .crd_pck_avail_next(),
      .crd_pck_lm_valid (crd_pck_lm_valid),
      .crd_pck_lm_data  (crd_pck_lm_data),
      .pck_crd_lm_ready (pck_crd_lm_ready),
      .upk_crd_row_free (row_free),
      .upk_crd_lm_valid (upk_lm_valid),
      .upk_crd_lm_data  (upk_lm_data),
      .crd_upk_limit    (crd_upk_limit),
      .crd_rtx_credits  (crd_rtx_credits),
      .crd_rtx_starved  (crd_rtx_starved),
      .crd_rtx_reclaim  (crd_rtx_reclaim),
      .crd_rtx_owed     (crd_rtx_owed),
      .rtx_crd_hdr_sent (rtx_crd_hdr_sent),
      .rtx_crd_hdr_valid(hdr_valid),
      .rtx_crd_credits  (hdr_credits),
      .rtx_crd_starved  (hdr_starved),
      .rtx_crd_reclaim  (hdr_reclaim),
      .trn_link_init    (trn_link_init),
      .cfg_crd_alloc    (cfg_crd_alloc),
      .cfg_pool_cap     (cfg_pool_cap),
      .cfg_crd_poll     (cfg_crd_poll),
      .cfg_ack_coalesce (8'd8),
      .crd_pwr_idle     (crd_pwr_idle)
  );

  // Sender side. cd_pck charges a class only what crd_pck_avail offers, and
  // the partner never grants more than 255 rows beyond what we used.
  always_comb begin
    use_valid = 1'b0;
    for (int c = 0; c < NC; c++) begin
      if (use_class == 3'(c) && {3'b000, use_slots} <= crd_pck_avail[c*10+:10]) begin
        use_valid = use_valid_in;
      end
    end
  end

  // A release LM is charged in the cycle before it shows on crd_pck_lm_*
  assign lm_new = crd_pck_lm_valid && !lm_seen;

  always_comb begin
    grant_fits = 1'b1;
    for (int c = 0; c < NC; c++) begin
      grant_step[c] = hdr_credits[c*8+:8] - sent_grant[c*8+:8];
      avail_now[c]  = model_avail[c] -
          (lm_new ? 13'(crd_pck_lm_data[CD_LM_REL_LSB+c*8+:8]) * 4 : 13'sd0);
      if (avail_now[c] + 13'(grant_step[c]) * 4 > 13'sd1020) grant_fits = 1'b0;
    end
  end

  assign hdr_valid = hdr_valid_in && grant_fits;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      avail_next[c] = avail_now[c] + (hdr_valid ? 13'(grant_step[c]) * 4 : 13'sd0) -
          ((use_valid && use_class == 3'(c)) ? 13'(use_slots) : 13'sd0);
    end
  end

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      sent_grant <= '0;
      lm_seen    <= 1'b0;
      for (int c = 0; c < NC; c++) model_avail[c] <= '0;
    end else if (trn_link_init) begin
      sent_grant <= '0;
      lm_seen    <= 1'b0;
      for (int c = 0; c < NC; c++) model_avail[c] <= '0;
    end else begin
      if (hdr_valid) sent_grant <= hdr_credits;
      lm_seen <= crd_pck_lm_valid;
      for (int c = 0; c < NC; c++) model_avail[c] <= avail_next[c];
    end
  end

  // Receiver side. Rows arrive only against grant not yet used, a row is
  // freed only after it arrived, and a release returns only unused grant.
  assign upk_lm_release = upk_lm_data[7:0] == CD_OP_LM &&
      upk_lm_data[CD_LM_SUB_LSB+:8] == CD_LM_CRD_RELEASE;

  always_comb begin
    release_fits = 1'b1;
    for (int c = 0; c < NC; c++) begin
      rx_outstanding[c] = crd_rtx_credits[c*8+:8] - rx_base[c];
      rx_unused[c] = rx_outstanding[c] - rx_busy[c];
      arrive[c] = arrive_in[c] && rx_unused[c] != 8'd0;
      row_free[c] = row_free_in[c] && rx_busy[c] != 8'd0;
      if (upk_lm_release && upk_lm_data[CD_LM_REL_LSB+c*8+:8] > rx_unused[c] - 8'(arrive[c])) begin
        release_fits = 1'b0;
      end
    end
  end

  assign upk_lm_valid = upk_lm_valid_in && release_fits;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      rx_release[c] = (upk_lm_valid && upk_lm_release) ? upk_lm_data[CD_LM_REL_LSB+c*8+:8] : 8'd0;
    end
  end

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      linked     <= 1'b0;
      rx_prev_ok <= 1'b0;
      for (int c = 0; c < NC; c++) begin
        rx_base[c]    <= '0;
        rx_busy[c]    <= '0;
        rx_prev[c]    <= '0;
        rx_skipped[c] <= '0;
      end
    end else if (trn_link_init) begin
      linked     <= 1'b1;
      rx_prev_ok <= 1'b0;
      for (int c = 0; c < NC; c++) begin
        rx_base[c]    <= '0;
        rx_busy[c]    <= '0;
        rx_prev[c]    <= crd_rtx_credits[c*8+:8];
        rx_skipped[c] <= '0;
      end
    end else begin
      rx_prev_ok <= 1'b1;
      for (int c = 0; c < NC; c++) begin
        rx_base[c]    <= rx_base[c] + 8'(row_free[c]) + rx_release[c];
        rx_busy[c]    <= rx_busy[c] + 8'(arrive[c]) - 8'(row_free[c]);
        rx_prev[c]    <= crd_rtx_credits[c*8+:8];
        rx_skipped[c] <= rx_skipped[c] + rx_release[c];
      end
    end
  end

  always_comb begin
    rx_sum = '0;
    for (int c = 0; c < NC; c++) rx_sum += 11'(rx_outstanding[c]);
  end

`ifdef FORMAL
  // Start in reset
  logic fv_started = 1'b0;
  always_ff @(posedge lclk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!lrst_n);
`endif

`ifndef CD_FV_RX_ONLY
  // Sender: the slots offered are four per granted row less those used
  for (genvar c = 0; c < NC; c++) begin : g_tx
    `CD_FV_ASSERT(a_avail_model, lclk, lrst_n, 13'(crd_pck_avail[c*10+:10]) == avail_now[c])
    `CD_FV_ASSERT(a_avail_not_negative, lclk, lrst_n, avail_now[c] >= 0)
  end
`endif

`ifndef CD_FV_TX_ONLY
  // Receiver: the grant covers the rows in the buffer, moves only forward
  // and stays within the allocation plus the pool cap
  for (genvar c = 0; c < NC; c++) begin : g_rx
    `CD_FV_ASSERT(a_grant_covers_buffer, lclk, lrst_n, rx_outstanding[c] >= rx_busy[c])
    `CD_FV_ASSERT(a_grant_forward, lclk, lrst_n,
                  !rx_prev_ok || 9'(8'(crd_rtx_credits[c*8+:8] - rx_prev[c])) <=
                                 9'(cfg_crd_alloc[c*8+:8]) + 9'(cfg_pool_cap))
    `CD_FV_ASSERT(a_grant_cap, lclk, lrst_n,
                  9'(rx_outstanding[c]) <= 9'(cfg_crd_alloc[c*8+:8]) + 9'(cfg_pool_cap))

    // The parser's limit trails the grant by exactly the rows released, so
    // counted in rows started it admits exactly the unused grant
    `CD_FV_ASSERT(a_upk_limit, lclk, lrst_n,
                  8'(crd_rtx_credits[c*8+:8] - crd_upk_limit[c*8+:8]) == rx_skipped[c])
  end

  // Receiver: all outstanding grants fit the buffer beside the head rows
  `CD_FV_ASSERT(a_grant_fits_buffer, lclk, lrst_n, rx_sum <= 11'(ROWS))
`endif

`ifdef FORMAL
  // Induction helpers on internal state. They restate what the unit
  // description says the registers hold, so k-induction closes in one step.
  logic [10:0] alloc_sum;
  logic        cap_ok;

  always_comb begin
    alloc_sum = '0;
    cap_ok    = 1'b1;
    for (int c = 0; c < NC; c++) begin
      alloc_sum += 11'(cfg_crd_alloc[c*8+:8]);
      if (9'(cfg_pool_cap) + 9'(cfg_crd_alloc[c*8+:8]) > 9'd255) cap_ok = 1'b0;
    end
  end

  `CD_FV_ASSERT(h_config, lclk, lrst_n, alloc_sum <= 11'(ROWS) && cap_ok)
`ifndef CD_FV_RX_ONLY
  `CD_FV_ASSERT(h_tx_grant, lclk, lrst_n, u_dut.crd_tx_grant == sent_grant)
`endif
`ifndef CD_FV_TX_ONLY
  `CD_FV_ASSERT(h_pool_unlinked, lclk, lrst_n, linked || u_dut.crd_rx_pool == 8'd0)
  for (genvar c = 0; c < NC; c++) begin : g_help
    `CD_FV_ASSERT(h_outstanding, lclk, lrst_n,
                  !linked || rx_outstanding[c] == cfg_crd_alloc[c*8+:8] + u_dut.crd_rx_lent[c*8+:8])
    `CD_FV_ASSERT(h_unlinked, lclk, lrst_n,
                  linked || (crd_rtx_credits[c*8+:8] == 8'd0 && rx_base[c] == 8'd0 &&
                             rx_busy[c] == 8'd0 && u_dut.crd_rx_lent[c*8+:8] == 8'd0))
    `CD_FV_ASSERT(h_lent_cap, lclk, lrst_n, u_dut.crd_rx_lent[c*8+:8] <= cfg_pool_cap)
  end
`endif
`endif

  // Reachability
  `CD_FV_COVER(c_release, lclk, lrst_n, lm_new)
  `CD_FV_COVER(c_pool_empty, lclk, lrst_n, rx_prev_ok && rx_sum == 11'(ROWS))

endmodule
