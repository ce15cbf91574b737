// Formal harness for the write queue bound of cd_upk_prs

module cd_upk_prs_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         init,
    input logic         in_valid,
    input logic [511:0] in_data,
    input logic [  1:0] in_beat,
    input logic [ 39:0] limit
);

  logic [2559:0] stg_data;
  logic [   9:0] stg_fill;
  logic [   4:0] pend_zero;
  logic          wq_valid;
  logic [   2:0] wq_class;
  logic [ 511:0] wq_data;
  logic [   3:0] b_valid;
  logic [ 327:0] b_data;
  logic          lm_valid;
  logic [ 127:0] lm_data;
  logic          wlm_valid;
  logic [   1:0] wlm_width;
  logic [   7:0] wlm_epoch;
  logic          err;
  logic          over;
  logic          idle;

  // The receive buffer takes the head row in every cycle it is there
  cd_upk_prs u_dut (
      .lclk         (clk),
      .lrst_n       (rst_n),
      .prs_init     (init),
      .prs_in_valid (in_valid),
      .prs_in_data  (in_data),
      .prs_in_beat  (in_beat),
      .prs_limit    (limit),
      .prs_stg_data (stg_data),
      .prs_stg_fill (stg_fill),
      .prs_pend_zero(pend_zero),
      .prs_wq_valid (wq_valid),
      .prs_wq_class (wq_class),
      .prs_wq_data  (wq_data),
      .prs_wq_pop   (wq_valid),
      .prs_b_valid  (b_valid),
      .prs_b_data   (b_data),
      .prs_lm_valid (lm_valid),
      .prs_lm_data  (lm_data),
      .prs_wlm_valid(wlm_valid),
      .prs_wlm_width(wlm_width),
      .prs_wlm_epoch(wlm_epoch),
      .prs_err      (err),
      .prs_over     (over),
      .prs_idle     (idle)
  );

`ifdef FORMAL
  logic fv_started = 1'b0;
  logic fv_last_valid;
  logic [1:0] fv_last_beat;

  always_ff @(posedge clk) begin
    fv_started    <= 1'b1;
    fv_last_valid <= in_valid;
    fv_last_beat  <= in_beat;
  end
  always_comb if (!fv_started) assume (!rst_n);

  // Payload framing from cd_rtx: four beats on consecutive cycles
  always_comb begin
    if (fv_started && fv_last_valid && fv_last_beat != 2'd3) begin
      assume (in_valid && in_beat == fv_last_beat + 2'd1);
    end
    if (in_valid && in_beat != 2'd0) begin
      assume (fv_started && fv_last_valid);
    end
  end

  // Four slots for every queued row plus the staged slots stay within 19,
  // because a beat brings four slots and the queue drains a row a cycle
  logic [5:0] fv_weight;

  always_comb begin
    fv_weight = {(u_dut.wq_wr_ptr_q - u_dut.wq_rd_ptr_q), 2'b00};
    for (int c = 0; c < 5; c++) fv_weight = fv_weight + 6'(stg_fill[2*c+:2]);
  end

  a_wq_weight :
  assert property (@(posedge clk) disable iff (!rst_n) fv_weight <= 6'd19);

  // The fill at the port is a copy of the fill register, and induction needs
  // that said, or it starts from a copy that disagrees with the register
  a_fill_port :
  assert property (@(posedge clk) disable iff (!rst_n) stg_fill == u_dut.prs_fill_q);

  a_wq_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_dut.wq_wr_ptr_q - u_dut.wq_rd_ptr_q <= 3'd4);
`endif

endmodule
