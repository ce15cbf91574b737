// Assertions for cd_crd

module cd_crd_chk #(
    parameter int NC = 5,
    parameter int POOL_ROWS = 187
) (
    input logic             lclk,
    input logic             lrst_n,
    input logic             trn_link_init,
    input logic             use_valid,
    input logic [      2:0] use_class,
    input logic [      6:0] use_slots,
    input logic [ NC*8-1:0] tx_grant,
    input logic [NC*10-1:0] tx_used,
    input logic [NC*10-1:0] tx_avail,
    input logic             lm_valid,
    input logic             lm_ready,
    input logic [    127:0] lm_data,
    input logic [ NC*8-1:0] rx_lent,
    input logic [      7:0] rx_pool,
    input logic [ NC*8-1:0] cfg_crd_alloc,
    input logic [      7:0] cfg_pool_cap,
    input logic             reclaim,
    input logic [   NC-1:0] row_free,
    input logic [ NC*8-1:0] upk_limit,
    input logic             owed
);

  default clocking cb @(posedge lclk);
  endclocking
  default disable iff (!lrst_n || trn_link_init);

  logic            inited;
  int              alloc_sum;
  int              lent_sum;
  logic [NC*8-1:0] alloc_at_init;
  logic [NC*8-1:0] rows_freed;

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) inited <= 1'b0;
    else if (trn_link_init) inited <= 1'b1;
  end

  // Rows freed since the link layer was initialised, per class
  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      alloc_at_init <= '0;
      rows_freed    <= '0;
    end else if (trn_link_init) begin
      alloc_at_init <= cfg_crd_alloc;
      rows_freed    <= '0;
    end else begin
      for (int c = 0; c < NC; c++) rows_freed[c*8+:8] <= rows_freed[c*8+:8] + 8'(row_free[c]);
    end
  end

  always_comb begin
    alloc_sum = 0;
    lent_sum  = 0;
    for (int c = 0; c < NC; c++) begin
      alloc_sum += int'(cfg_crd_alloc[c*8+:8]);
      lent_sum += int'(rx_lent[c*8+:8]);
    end
  end

  // Sender counters
  a_use_fits :
  assert property (use_valid |-> {3'b0, use_slots} <= tx_avail[use_class*10+:10]);
  for (genvar c = 0; c < NC; c++) begin : g_class
    a_avail_identity :
    assert property (tx_avail[c*10+:10] == 10'({tx_grant[c*8+:8], 2'b00} - tx_used[c*10+:10]));
    a_avail_range :
    assert property (tx_avail[c*10+:10] <= 10'd1020);
    a_lent_cap :
    assert property (rx_lent[c*8+:8] <= cfg_pool_cap);

    // The parser admits the dedicated rows, every row freed since then and
    // the rows on loan, and nothing more. Released rows leave the limit
    // together with the loan they came from.
    a_upk_limit :
    assert property (upk_limit[c*8+:8] ==
                     8'(alloc_at_init[c*8+:8] + rows_freed[c*8+:8] + rx_lent[c*8+:8]));
    c_lend :
    cover property (rx_lent[c*8+:8] != '0);
  end

  // Receiver pool: rows lent plus rows free stay constant
  a_pool_conserved :
  assert property (inited && alloc_sum < POOL_ROWS |-> int'(rx_pool) + lent_sum == POOL_ROWS - alloc_sum);

  // Credit release message
  a_lm_hold :
  assert property (lm_valid && !lm_ready |=> lm_valid && $stable(lm_data));
  a_lm_format :
  assert property (lm_valid |-> lm_data[15:0] == 16'h0108 && lm_data[127:56] == '0);

  c_reclaim :
  cover property (reclaim);
  c_release :
  cover property (lm_valid && lm_ready);
  c_owed :
  cover property (owed);

endmodule

bind cd_crd cd_crd_chk u_cd_crd_chk (
    .lclk         (lclk),
    .lrst_n       (lrst_n),
    .trn_link_init(trn_link_init),
    .use_valid    (pck_crd_use_valid),
    .use_class    (pck_crd_use_class),
    .use_slots    (pck_crd_use_slots),
    .tx_grant     (crd_tx_grant),
    .tx_used      (crd_tx_used),
    .tx_avail     (crd_tx_avail),
    .lm_valid     (crd_pck_lm_valid),
    .lm_ready     (pck_crd_lm_ready),
    .lm_data      (crd_pck_lm_data),
    .rx_lent      (crd_rx_lent),
    .rx_pool      (crd_rx_pool),
    .cfg_crd_alloc(cfg_crd_alloc),
    .cfg_pool_cap (cfg_pool_cap),
    .reclaim      (crd_rtx_reclaim),
    .row_free     (upk_crd_row_free),
    .upk_limit    (crd_upk_limit),
    .owed         (crd_rtx_owed)
);
