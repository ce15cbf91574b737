// Work at a sleeping die's ports with its lclk stopped, and FEC windows counted across a retrain

// The specification asks for QACTIVE on local work in SLEEP and OFF without a time. The path is
// a synchronizer and a flop on aclk, a handful of cycles, so 64 aclk cycles leaves a wide margin.
localparam int QACTIVE_RISE_MAX = 64;
localparam int QACTIVE_WAIT_MAX = 1000;
localparam logic [31:0] PWR_TMR_QACTIVE_64 = 32'h0040_1000;
localparam logic [47:0] LCLK_STOP_ADDRESS = 48'h7000;

function automatic void report_mismatch(string what, string expected, string seen);
  tb_error($sformatf("%s seed %0d: %s, expected %s, seen %s", test_name, seed, what, expected,
                     seen));
endfunction

function automatic logic die_qactive(bit on_b);
  return on_b ? die_b.qactive : die_a.qactive;
endfunction

function automatic void hold_lclk(bit on_b, bit hold);
  if (on_b) die_b.lclk_hold = hold;
  else die_a.lclk_hold = hold;
endfunction

function automatic logic lclk_running(bit on_b);
  return on_b ? die_b.lclk_enable : die_a.lclk_enable;
endfunction

function automatic logic port_valid(bit on_b);
  if (on_b)
    return die_b.s_axi_arvalid | die_b.s_axi_awvalid | die_b.s_axi_wvalid | die_b.s_axis_tvalid |
           die_b.s_flit_valid;
  return die_a.s_axi_arvalid | die_a.s_axi_awvalid | die_a.s_axi_wvalid | die_a.s_axis_tvalid |
         die_a.s_flit_valid;
endfunction

function automatic string work_name(int kind);
  case (kind)
    0: return "ARVALID";
    1: return "AWVALID and WVALID";
    2: return "TVALID";
    default: return "s_flit_valid";
  endcase
endfunction

// Delivered work of one kind from a die, as its reference model counts it
function automatic int unsigned work_delivered(bit from_b, int kind);
  case (kind)
    0: return from_b ? axi_ba.reads_data_checked : axi_ab.reads_data_checked;
    1: return from_b ? axi_ba.writes_checked : axi_ab.writes_checked;
    2: return from_b ? stream_ba.beats_checked : stream_ab.beats_checked;
    default: return from_b ? flit_ba.flits_checked : flit_ab.flits_checked;
  endcase
endfunction

function automatic int unsigned work_errors(bit from_b);
  return from_b ? die_b.axi.r_errors + die_b.axi.b_errors : die_a.axi.r_errors + die_a.axi.b_errors;
endfunction

// One-beat INCR read or write of 64 bytes, a four-beat packet or one raw flit
task automatic present_work(input bit on_b, input int kind, input int round);
  logic [47:0] address = LCLK_STOP_ADDRESS + 48'(round * 64);
  case (kind)
    0:
    if (on_b) die_b.axi.axi_read(8'd2, address, 0, 6, BURST_INCR);
    else die_a.axi.axi_read(8'd2, address, 0, 6, BURST_INCR);
    1:
    if (on_b) die_b.axi.axi_write(8'd2, address, 0, 6, BURST_INCR);
    else die_a.axi.axi_write(8'd2, address, 0, 6, BURST_INCR);
    2:
    if (on_b) die_b.stream_src.stream_send(8'd1, 8'd1, 8'd0, 256);
    else die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 256);
    default:
    if (on_b) die_b.flit_src.flit_send(1);
    else die_a.flit_src.flit_send(1);
  endcase
endtask

function automatic int unsigned work_units(int kind);
  return kind == 2 ? 4 : 1;
endfunction

task automatic test_qactive_lclk_stop();
  bit ok;
  bit accepted;
  bit on_b = seed % 2 == 0;
  logic [1:0] state = ((seed - 1) / 2) % 2 ? OFF : SLEEP;
  string die = on_b ? "B" : "A";
  string state_name = state == OFF ? "OFF" : "SLEEP";
  int rounds = 2;
  void'($value$plusargs("ROUNDS=%d", rounds));
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;

  for (int round = 0; round < rounds; round++) begin
    int kind = (seed + round) % 4;
    int waited;
    int unsigned delivered_before = work_delivered(on_b, kind);
    int unsigned errors_before = work_errors(on_b);
    int unsigned delivered;
    string what = $sformatf("round %0d, die %s in %s, %s with lclk stopped", round, die,
                            state_name, work_name(kind));

    // Enter the state from die X on an idle link
    wait_lclk(500);
    if (state == OFF) begin
      lane_ab.mon.reinit_pending = 1;
      lane_ba.mon.reinit_pending = 1;
    end
    qchan(on_b, state, accepted);
    if (!accepted) begin
      report_mismatch($sformatf("round %0d, %s request at die %s on an idle link", round,
                                state_name, die), "QACCEPTn low", "denied or no answer");
      qchan_withdraw(on_b);
      continue;
    end

    // The SoC shortens QACTIVE_IDLE and stops the die's lclk
    wait_lclk(3000);
    write_reg(on_b, CD_PWR_TMR, PWR_TMR_QACTIVE_64);
    wait_lclk(50);
    hold_lclk(on_b, 1);
    wait_aclk(on_b, 4);
    if (lclk_running(on_b) !== 1'b0)
      report_mismatch(what, "lclk stopped at the clock gate", "still running");
    waited = 0;
    while (die_qactive(on_b) !== 1'b0 && waited < QACTIVE_WAIT_MAX) begin
      wait_aclk(on_b, 1);
      waited++;
    end
    if (die_qactive(on_b) !== 1'b0)
      report_mismatch($sformatf("round %0d, die %s QACTIVE in %s with no work", round, die,
                                state_name), "0 within QACTIVE_IDLE 64",
                      $sformatf("%b after %0d aclk cycles", die_qactive(on_b), waited));

    // New work at the closed port raises QACTIVE without lclk
    present_work(on_b, kind, round);
    waited = 0;
    while (port_valid(on_b) !== 1'b1 && waited < 100) begin
      wait_aclk(on_b, 1);
      waited++;
    end
    if (port_valid(on_b) !== 1'b1) report_mismatch(what, "a valid at the port", "none");
    waited = 0;
    while (die_qactive(on_b) !== 1'b1 && waited < QACTIVE_WAIT_MAX) begin
      wait_aclk(on_b, 1);
      waited++;
    end
    $display("RESULT qactive_lclk_stop round=%0d die=%s state=%s work=%s qactive=%b after %0d aclk cycles",
             round, die, state_name, work_name(kind), die_qactive(on_b), waited);
    if (die_qactive(on_b) !== 1'b1 || waited > QACTIVE_RISE_MAX)
      report_mismatch(what, $sformatf("QACTIVE 1 within %0d aclk cycles", QACTIVE_RISE_MAX),
                      $sformatf("%b after %0d aclk cycles", die_qactive(on_b), waited));
    if (lclk_running(on_b) !== 1'b0)
      report_mismatch(what, "lclk still stopped while QACTIVE was awaited", "running");

    // The SoC restarts lclk and lets the die out
    hold_lclk(on_b, 0);
    wait_lclk(20);
    qchan_withdraw(on_b);
    die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES * 2, ok);
    if (ok) die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES * 2, ok);
    if (!ok) begin
      report_mismatch(what, "both dies ACTIVE after QREQn rose", "not ACTIVE");
      return;
    end
    lane_ab.mon.reinit_pending = 0;
    lane_ba.mon.reinit_pending = 0;
    drain(DRAIN_CYCLES, ok);
    delivered = work_delivered(on_b, kind) - delivered_before;
    if (delivered != work_units(kind))
      report_mismatch(what, $sformatf("%0d delivered and checked by the reference model",
                                      work_units(kind)), $sformatf("%0d", delivered));
    if (work_errors(on_b) != errors_before)
      report_mismatch(what, "OKAY response", $sformatf("%0d error responses",
                                                       work_errors(on_b) - errors_before));
  end
endtask

// FEC on at x16 under load both ways: one symbol error in every codeword of every data flit, then
// two errors in one codeword of 30 percent of the flits until a receiver's error run asks for a
// retrain. Every window that reached a receiver whole before it left data mode counts.
task automatic test_fec_exit_count();
  bit ok;
  int waited;
  logic [31:0] crc_errors[2];
  logic [31:0] retrains[2];
  fec_counters_t counters[2];
  int unsigned expected_crc[2];
  int unsigned expected_corrected[2];
  int unsigned expected_uncorrected[2];
  int unsigned requests_ab;
  int unsigned requests_ba;
  fec_start();
  set_ber(0.0);
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  start_link_traffic(48);
  wait_lclk(300);

  // Correctable damage on every data flit
  lane_ab.mon.symbol_codewords = 8;
  lane_ba.mon.symbol_codewords = 8;
  lane_ab.mon.symbol_flits = 1 << 30;
  lane_ba.mon.symbol_flits = 1 << 30;
  wait_lclk(2000);

  // Uncorrectable codewords in 30 percent of the flits
  lane_ab.mon.uncorrectable = 1;
  lane_ba.mon.uncorrectable = 1;
  lane_ab.mon.fer = 0.3;
  lane_ba.mon.fer = 0.3;
  waited = 0;
  while (lane_ab.mon.rx_retrain_requests == 0 && lane_ba.mon.rx_retrain_requests == 0 &&
         waited < 40000) begin
    if (sources_idle()) start_link_traffic(16);
    // A run of eight judged errors is rare at 30 percent, so B's run is completed on purpose
    if (waited == 12000) lane_ab.mon.corrupt_burst = 8;
    wait_lclk(16);
    waited += 16;
  end
  requests_ab = lane_ab.mon.rx_retrain_requests;
  requests_ba = lane_ba.mon.rx_retrain_requests;
  lane_ab.mon.fer = 0.0;
  lane_ba.mon.fer = 0.0;
  lane_ab.mon.uncorrectable = 0;
  lane_ba.mon.uncorrectable = 0;
  lane_ab.mon.symbol_flits = 0;
  lane_ba.mon.symbol_flits = 0;
  lane_ab.mon.corrupt_burst = 0;
  $display("RESULT fec_exit_count retrain request after %0d cycles of 30 percent damage: B receiver %0d, A receiver %0d",
           waited, requests_ab, requests_ba);
  if (requests_ab == 0 && requests_ba == 0) begin
    report_mismatch("error run under FEC damage", "a retrain request from eight judged errors",
                    "none within 40000 cycles");
    return;
  end

  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  if (ok) die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  if (!ok) begin
    report_mismatch("retrain after the error run", "both dies ACTIVE", "not ACTIVE");
    return;
  end
  drain(DRAIN_CYCLES, ok);
  wait_lclk(500);

  // Registers of each receiver against the windows the lanes carried to it
  for (int d = 0; d < 2; d++) begin
    read_reg(d, CD_CRC_ERRS, crc_errors[d]);
    read_reg(d, CD_RETRAINS, retrains[d]);
    read_fec_counters(d, counters[d]);
  end
  expected_crc[0] = lane_ba.mon.rx_crc_counted;
  expected_crc[1] = lane_ab.mon.rx_crc_counted;
  expected_corrected[0] = lane_ba.mon.rx_fec_corrected_counted;
  expected_corrected[1] = lane_ab.mon.rx_fec_corrected_counted;
  expected_uncorrected[0] = lane_ba.mon.rx_fec_uncorrected_counted;
  expected_uncorrected[1] = lane_ab.mon.rx_fec_uncorrected_counted;
  for (int d = 0; d < 2; d++) begin
    string die = d ? "B" : "A";
    $display("RESULT fec_exit_count die=%s CD_CRC_ERRS=%0d expected=%0d CD_FEC_CORR=%0d expected=%0d CD_FEC_UNCORR=%0d expected=%0d CD_RETRAINS=%0d",
             die, crc_errors[d], expected_crc[d], counters[d].corrected, expected_corrected[d],
             counters[d].uncorrected, expected_uncorrected[d], retrains[d]);
    if (crc_errors[d] != expected_crc[d])
      report_mismatch($sformatf("die %s CD_CRC_ERRS after the retrain", die),
                      $sformatf("%0d", expected_crc[d]), $sformatf("%0d", crc_errors[d]));
    if (counters[d].corrected != expected_corrected[d])
      report_mismatch($sformatf("die %s CD_FEC_CORR after the retrain", die),
                      $sformatf("%0d", expected_corrected[d]),
                      $sformatf("%0d", counters[d].corrected));
    if (counters[d].uncorrected != expected_uncorrected[d])
      report_mismatch($sformatf("die %s CD_FEC_UNCORR after the retrain", die),
                      $sformatf("%0d", expected_uncorrected[d]),
                      $sformatf("%0d", counters[d].uncorrected));
  end
  $display("RESULT fec_exit_count lanes A->B: symbols %0d uncorrectable %0d windows %0d failed %0d beats after exit %0d; B->A: symbols %0d uncorrectable %0d windows %0d failed %0d beats after exit %0d",
           lane_ab.mon.symbols_made, lane_ab.mon.uncorrectable_made, lane_ab.mon.rx_windows,
           lane_ab.mon.rx_crc_errors, lane_ab.mon.beats_after_exit, lane_ba.mon.symbols_made,
           lane_ba.mon.uncorrectable_made, lane_ba.mon.rx_windows, lane_ba.mon.rx_crc_errors,
           lane_ba.mon.beats_after_exit);
  if (lane_ab.mon.uncorrectable_made == 0 || lane_ba.mon.uncorrectable_made == 0)
    report_mismatch("damage on the lanes", "uncorrectable flits both ways", "none in one direction");
endtask
