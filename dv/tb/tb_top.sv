// Two Cordierite-D2D dies back to back through lane models and sideband wires

`timescale 1ns / 1ps

module tb_top;

  import tb_pkg::*;

  `include "cd_reg_defs.vh"

  // Clocks: one link clock for both dies, an auxiliary clock per die at its own phase
  logic lclk = 1'b0;
  logic aclk_a = 1'b0;
  logic aclk_b = 1'b0;
  logic lrst_n_a = 1'b1;
  logic arst_n_a = 1'b1;
  logic lrst_n_b = 1'b1;
  logic arst_n_b = 1'b1;
  real  aclk_phase_a = 0.0;
  real  aclk_phase_b = 0.0;

  always #1.0415 lclk = ~lclk;

  initial begin
    #(aclk_phase_a);
    forever #5.0 aclk_a = ~aclk_a;
  end

  initial begin
    #(aclk_phase_b);
    forever #5.0 aclk_b = ~aclk_b;
  end

  always @(posedge lclk) lclk_cycle <= lclk_cycle + 1;

  // Dies and channel
  logic [575:0] a_tx_data;
  logic [575:0] a_rx_data;
  logic [35:0] a_pwr_req;
  logic [35:0] a_pwr_ack;
  logic [17:0] a_rx_eidle;
  logic [575:0] b_tx_data;
  logic [575:0] b_rx_data;
  logic [35:0] b_pwr_req;
  logic [35:0] b_pwr_ack;
  logic [17:0] b_rx_eidle;
  logic a_sb_clk;
  logic a_sb_data;
  logic b_sb_clk;
  logic b_sb_data;
  logic a_sb_rx_clk;
  logic a_sb_rx_data;
  logic b_sb_rx_clk;
  logic b_sb_rx_data;

  tb_die die_a (
      .lclk(lclk),
      .lrst_n(lrst_n_a),
      .aclk(aclk_a),
      .arst_n(arst_n_a),
      .phy_tx_data(a_tx_data),
      .phy_rx_data(a_rx_data),
      .phy_pwr_req(a_pwr_req),
      .phy_pwr_ack(a_pwr_ack),
      .phy_rx_eidle(a_rx_eidle),
      .sb_tx_clk(a_sb_clk),
      .sb_tx_data(a_sb_data),
      .sb_rx_clk(a_sb_rx_clk),
      .sb_rx_data(a_sb_rx_data)
  );

  tb_die die_b (
      .lclk(lclk),
      .lrst_n(lrst_n_b),
      .aclk(aclk_b),
      .arst_n(arst_n_b),
      .phy_tx_data(b_tx_data),
      .phy_rx_data(b_rx_data),
      .phy_pwr_req(b_pwr_req),
      .phy_pwr_ack(b_pwr_ack),
      .phy_rx_eidle(b_rx_eidle),
      .sb_tx_clk(b_sb_clk),
      .sb_tx_data(b_sb_data),
      .sb_rx_clk(b_sb_rx_clk),
      .sb_rx_data(b_sb_rx_data)
  );

  tb_lane_model lane_ab (
      .lclk(lclk),
      .tx_data(a_tx_data),
      .tx_ack(a_pwr_ack),
      .rx_ack(b_pwr_ack),
      .rx_data(b_rx_data),
      .rx_eidle(b_rx_eidle)
  );

  tb_lane_model lane_ba (
      .lclk(lclk),
      .tx_data(b_tx_data),
      .tx_ack(b_pwr_ack),
      .rx_ack(a_pwr_ack),
      .rx_data(a_rx_data),
      .rx_eidle(a_rx_eidle)
  );

  tb_sb_wire sb_ab (
      .aclk(aclk_b),
      .tx_clk(a_sb_clk),
      .tx_data(a_sb_data),
      .rx_clk(b_sb_rx_clk),
      .rx_data(b_sb_rx_data)
  );

  tb_sb_wire sb_ba (
      .aclk(aclk_a),
      .tx_clk(b_sb_clk),
      .tx_data(b_sb_data),
      .rx_clk(a_sb_rx_clk),
      .rx_data(a_sb_rx_data)
  );

  // Reference models, one per direction and traffic kind. They watch from the
  // fourth cycle, once the power-on reset has reached every flop.
  wire ref_on = lclk_cycle >= 4;

  tb_axi_ref axi_ab (
      .lclk(lclk),
      .loc_aw(die_a.s_aw),
      .loc_aw_valid(die_a.s_axi_awvalid && ref_on),
      .loc_aw_ready(die_a.s_axi_awready),
      .loc_w(die_a.s_w),
      .loc_w_valid(die_a.s_axi_wvalid && ref_on),
      .loc_w_ready(die_a.s_axi_wready),
      .loc_b_id(die_a.s_axi_bid),
      .loc_b_resp(die_a.s_axi_bresp),
      .loc_b_user(die_a.s_axi_buser),
      .loc_b_valid(die_a.s_axi_bvalid && ref_on),
      .loc_b_ready(die_a.s_axi_bready),
      .loc_ar(die_a.s_ar),
      .loc_ar_valid(die_a.s_axi_arvalid && ref_on),
      .loc_ar_ready(die_a.s_axi_arready),
      .loc_r(die_a.s_r),
      .loc_r_valid(die_a.s_axi_rvalid && ref_on),
      .loc_r_ready(die_a.s_axi_rready),
      .far_aw(die_b.m_aw),
      .far_aw_valid(die_b.m_axi_awvalid && ref_on),
      .far_aw_ready(die_b.m_axi_awready),
      .far_w(die_b.m_w),
      .far_w_valid(die_b.m_axi_wvalid && ref_on),
      .far_w_ready(die_b.m_axi_wready),
      .far_b_id(die_b.m_axi_bid),
      .far_b_resp(die_b.m_axi_bresp),
      .far_b_user(die_b.m_axi_buser),
      .far_b_valid(die_b.m_axi_bvalid && ref_on),
      .far_b_ready(die_b.m_axi_bready),
      .far_ar(die_b.m_ar),
      .far_ar_valid(die_b.m_axi_arvalid && ref_on),
      .far_ar_ready(die_b.m_axi_arready),
      .far_r(die_b.m_r),
      .far_r_valid(die_b.m_axi_rvalid && ref_on),
      .far_r_ready(die_b.m_axi_rready)
  );

  tb_axi_ref axi_ba (
      .lclk(lclk),
      .loc_aw(die_b.s_aw),
      .loc_aw_valid(die_b.s_axi_awvalid && ref_on),
      .loc_aw_ready(die_b.s_axi_awready),
      .loc_w(die_b.s_w),
      .loc_w_valid(die_b.s_axi_wvalid && ref_on),
      .loc_w_ready(die_b.s_axi_wready),
      .loc_b_id(die_b.s_axi_bid),
      .loc_b_resp(die_b.s_axi_bresp),
      .loc_b_user(die_b.s_axi_buser),
      .loc_b_valid(die_b.s_axi_bvalid && ref_on),
      .loc_b_ready(die_b.s_axi_bready),
      .loc_ar(die_b.s_ar),
      .loc_ar_valid(die_b.s_axi_arvalid && ref_on),
      .loc_ar_ready(die_b.s_axi_arready),
      .loc_r(die_b.s_r),
      .loc_r_valid(die_b.s_axi_rvalid && ref_on),
      .loc_r_ready(die_b.s_axi_rready),
      .far_aw(die_a.m_aw),
      .far_aw_valid(die_a.m_axi_awvalid && ref_on),
      .far_aw_ready(die_a.m_axi_awready),
      .far_w(die_a.m_w),
      .far_w_valid(die_a.m_axi_wvalid && ref_on),
      .far_w_ready(die_a.m_axi_wready),
      .far_b_id(die_a.m_axi_bid),
      .far_b_resp(die_a.m_axi_bresp),
      .far_b_user(die_a.m_axi_buser),
      .far_b_valid(die_a.m_axi_bvalid && ref_on),
      .far_b_ready(die_a.m_axi_bready),
      .far_ar(die_a.m_ar),
      .far_ar_valid(die_a.m_axi_arvalid && ref_on),
      .far_ar_ready(die_a.m_axi_arready),
      .far_r(die_a.m_r),
      .far_r_valid(die_a.m_axi_rvalid && ref_on),
      .far_r_ready(die_a.m_axi_rready)
  );

  tb_axis_ref stream_ab (
      .lclk(lclk),
      .src(die_a.s_beat),
      .src_valid(die_a.s_axis_tvalid && ref_on),
      .src_ready(die_a.s_axis_tready),
      .dst(die_b.m_beat),
      .dst_valid(die_b.m_axis_tvalid && ref_on),
      .dst_ready(die_b.m_axis_tready)
  );

  tb_axis_ref stream_ba (
      .lclk(lclk),
      .src(die_b.s_beat),
      .src_valid(die_b.s_axis_tvalid && ref_on),
      .src_ready(die_b.s_axis_tready),
      .dst(die_a.m_beat),
      .dst_valid(die_a.m_axis_tvalid && ref_on),
      .dst_ready(die_a.m_axis_tready)
  );

  tb_flit_ref flit_ab (
      .lclk(lclk),
      .src_data(die_a.s_flit_data),
      .src_valid(die_a.s_flit_valid && ref_on),
      .src_ready(die_a.s_flit_ready),
      .dst_data(die_b.m_flit_data),
      .dst_last(die_b.m_flit_last),
      .dst_valid(die_b.m_flit_valid && ref_on),
      .dst_ready(die_b.m_flit_ready)
  );

  tb_flit_ref flit_ba (
      .lclk(lclk),
      .src_data(die_b.s_flit_data),
      .src_valid(die_b.s_flit_valid && ref_on),
      .src_ready(die_b.s_flit_ready),
      .dst_data(die_a.m_flit_data),
      .dst_last(die_a.m_flit_last),
      .dst_valid(die_a.m_flit_valid && ref_on),
      .dst_ready(die_a.m_flit_ready)
  );

  // No port of a domain in reset takes or offers a transfer
  function automatic void check_quiet(string die, logic [11:0] readies, logic [7:0] valids);
    if (readies != '0)
      tb_error($sformatf("die %s ready %b while its link domain is in reset", die, readies));
    if (valids != '0)
      tb_error($sformatf("die %s valid %b while its link domain is in reset", die, valids));
  endfunction

  // The units' bound checkers start after a few edges of both clocks, for the
  // same reason as the power-on check below: flops behind a reset synchronizer
  // hold random values until their clock has ticked in reset.
  initial begin
    $assertoff(0, die_a.dut);
    $assertoff(0, die_b.dut);
    wait (lclk_cycle >= 24);
    $asserton(0, die_a.dut);
    $asserton(0, die_b.dut);
  end

  // Power-on reset is checked from the fourth cycle: with random initial values, flops whose reset
  // net starts low see no edge and only reset at their first clock
  always @(posedge lclk) begin
    if (lclk_cycle >= 4 && (lrst_n_a === 1'b0 || arst_n_a === 1'b0))
      check_quiet("A", {
                  die_a.s_axi_awready,
                  die_a.s_axi_wready,
                  die_a.s_axi_arready,
                  die_a.s_axis_tready,
                  die_a.s_flit_ready,
                  die_a.m_axi_bready,
                  die_a.m_axi_rready,
                  5'b0
                  }, {
                  die_a.s_axi_bvalid,
                  die_a.s_axi_rvalid,
                  die_a.m_axi_awvalid,
                  die_a.m_axi_wvalid,
                  die_a.m_axi_arvalid,
                  die_a.m_axis_tvalid,
                  die_a.m_flit_valid,
                  1'b0
                  });
    if (lclk_cycle >= 4 && (lrst_n_b === 1'b0 || arst_n_b === 1'b0))
      check_quiet("B", {
                  die_b.s_axi_awready,
                  die_b.s_axi_wready,
                  die_b.s_axi_arready,
                  die_b.s_axis_tready,
                  die_b.s_flit_ready,
                  die_b.m_axi_bready,
                  die_b.m_axi_rready,
                  5'b0
                  }, {
                  die_b.s_axi_bvalid,
                  die_b.s_axi_rvalid,
                  die_b.m_axi_awvalid,
                  die_b.m_axi_wvalid,
                  die_b.m_axi_arvalid,
                  die_b.m_axis_tvalid,
                  die_b.m_flit_valid,
                  1'b0
                  });
  end

  // APB answers only with arst_n high
  always @(posedge aclk_a)
    if (arst_n_a === 1'b0 && die_a.psel === 1'b1 && die_a.pready === 1'b1)
      tb_error("die A PREADY while arst_n is low");

  always @(posedge aclk_b)
    if (arst_n_b === 1'b0 && die_b.psel === 1'b1 && die_b.pready === 1'b1)
      tb_error("die B PREADY while arst_n is low");

  // Test settings from plusargs
  string test_name = "bringup_x16";
  int seed = 1;
  real fer = 1.0e-3;
  int load_pct = 5;
  int fail_lane = 6;
  int lane_delay = 14;
  int wake_cycles = 32;
  longint watchdog_cycles = 400000;
  bit test_done = 0;

  // FEC asked for per die (+FEC, +FEC_A, +FEC_B) and random bit errors on every lane (+BER)
  localparam logic [31:0] CFG_FEC_EN = 32'h40;
  localparam logic [31:0] CFG_LT_THRESH_RESET = 32'h200;
  bit fec_a = 0;
  bit fec_b = 0;
  real ber = 0.0;

  // Either die asking for FEC turns it on for the link
  function automatic bit fec_on();
    return fec_a || fec_b;
  endfunction

  // Bits to OR into every CD_LINK_CFG write of a die
  function automatic logic [31:0] fec_cfg(bit die_b);
    return ((die_b ? fec_b : fec_a) ? CFG_FEC_EN : 32'h0) | CFG_LT_THRESH_RESET;
  endfunction

  `include "tb_tests.svh"
  `include "tb_tests_thru.svh"
  `include "tb_tests_link.svh"
  `include "tb_tests_power.svh"
  `include "tb_tests_regs.svh"
  `include "tb_tests_stream.svh"
  `include "tb_tests_axi.svh"
  `include "tb_tests_events.svh"
  `include "tb_tests_fec.svh"
  `include "tb_tests_starved.svh"
  `include "tb_tests_exit.svh"
  `include "tb_tests_fix.svh"
  `include "tb_tests_reg_stale.svh"
  `include "tb_tests_power_storm.svh"
  `include "tb_tests_lclk_fec.svh"
  `include "tb_tests_stale_train.svh"
  `include "tb_tests_ackrace.svh"
  `include "tb_tests_fecleave.svh"
  `include "tb_tests_widthidle.svh"
  `include "tb_tests_sbout.svh"
  `include "tb_tests_xrand.svh"
  `include "tb_tests_off.svh"
  `include "tb_cover.svh"

  initial begin
    string fec_arg;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("FER=%f", fer));
    void'($value$plusargs("LOAD=%d", load_pct));
    void'($value$plusargs("FAIL_LANE=%d", fail_lane));
    void'($value$plusargs("DELAY=%d", lane_delay));
    // The lane model keeps 128 cycles of history, so a longer delay with its
    // skew would wrap silently
    if (lane_delay < 0 || lane_delay > 120) $fatal(1, "DELAY=%0d is outside 0 to 120", lane_delay);
    void'($value$plusargs("WAKE=%d", wake_cycles));
    // Every +FEC... plusarg matches "FEC", so plain +FEC is the one with nothing after it
    if ($value$plusargs("FEC%s", fec_arg) && fec_arg == "") begin
      fec_a = 1;
      fec_b = 1;
    end
    if ($test$plusargs("FEC_A")) fec_a = 1;
    if ($test$plusargs("FEC_B")) fec_b = 1;
    void'($value$plusargs("BER=%f", ber));
    if (ber < 0.0 || ber > 0.5) $fatal(1, "BER=%g is outside 0 to 0.5", ber);
    lane_ab.ber = ber;
    lane_ba.ber = ber;
    lane_ab.mon.fec = fec_on();
    lane_ba.mon.fec = fec_on();
    if (fec_on() || ber > 0.0) $display("FEC A %0d B %0d, bit error rate %g", fec_a, fec_b, ber);
    void'($urandom(seed));

    aclk_phase_a = real'($urandom % 1000) / 100.0;
    aclk_phase_b = real'($urandom % 1000) / 100.0;
    lane_ab.delay = lane_delay;
    lane_ba.delay = lane_delay;
    die_a.phy.wake_cycles = wake_cycles;
    die_b.phy.wake_cycles = wake_cycles;
    die_a.apb.name = "A apb";
    die_b.apb.name = "B apb";
    die_a.qch.name = "A qch";
    die_b.qch.name = "B qch";
    die_b.mem.name = "B mem";
    die_a.mem.name = "A mem";
    memory_defaults();
    lane_ab.mon.name = "A->B lanes";
    lane_ba.mon.name = "B->A lanes";
    axi_ab.name = "A->B axi";
    axi_ba.name = "B->A axi";
    stream_ab.name = "A->B stream";
    stream_ba.name = "B->A stream";
    flit_ab.name = "A->B flit";
    flit_ba.name = "B->A flit";
    sb_ab.name = "A->B sideband";
    sb_ba.name = "B->A sideband";
    die_a.phy.name = "A phy";
    die_b.phy.name = "B phy";

    // Resets fall just after time zero, so asynchronous resets see an edge
    #0.1;
    lrst_n_a = 1'b0;
    arst_n_a = 1'b0;
    lrst_n_b = 1'b0;
    arst_n_b = 1'b0;

    $display("TEST %s seed %0d", test_name, seed);
    run_test(test_name);
    finish_test();
  end

  // Cycle budget
  initial begin
    #1;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    wait (lclk_cycle >= longint'(watchdog_cycles) || test_done);
    if (!test_done) begin
      tb_error($sformatf("watchdog: %s did not finish within %0d cycles", test_name, watchdog_cycles
               ));
      $display("TEST FAILED %s", test_name);
      $finish;
    end
  end

endmodule
