// FEC option tests, included in tb_top after the other test files

localparam real FEC_BER_DEFAULT = 1.0e-5;
localparam real FEC_BER_TARGET_MAX = 1.0e-5;
localparam int FEC_GOODPUT_TARGET = 95;

// FEC counters of both dies
typedef struct {
  logic [31:0] corrected;
  logic [31:0] uncorrected;
} fec_counters_t;

task automatic read_fec_counters(input bit on_b, output fec_counters_t counters);
  read_reg(on_b, CD_FEC_CORR, counters.corrected);
  read_reg(on_b, CD_FEC_UNCORR, counters.uncorrected);
endtask

task automatic set_ber(input real rate);
  ber = rate;
  lane_ab.ber = rate;
  lane_ba.ber = rate;
endtask

// FEC on both dies and the monitors, and our code checked against galois before any traffic
task automatic fec_start();
  int flits;
  fec_a = 1;
  fec_b = 1;
  lane_ab.mon.fec = 1;
  lane_ba.mon.fec = 1;
  flits = lane_ab.mon.code_check(seed);
  if (flits < 0) tb_error("the testbench's FEC code differs from galois, or the check could not run");
  else $display("RESULT fec code_check flits=%0d matches galois", flits);
endtask

function automatic int unsigned monitor_retrains(bit from_b);
  int unsigned trainings = from_b ? lane_ba.mon.trainings : lane_ab.mon.trainings;
  return trainings > 0 ? trainings - 1 : 0;
endfunction

// Received windows as the monitors' far receivers decoded them
function automatic void print_fec_model(string when);
  $display("RESULT fec %s A->B: symbols_corrected=%0d windows_uncorrected=%0d framing_losses=%0d windows_dropped=%0d bits_flipped=%0d",
           when, lane_ab.mon.rx_fec_corrected, lane_ab.mon.rx_fec_uncorrected,
           lane_ab.mon.rx_framing_losses, lane_ab.mon.rx_fec_dropped, lane_ab.bits_flipped);
  $display("RESULT fec %s B->A: symbols_corrected=%0d windows_uncorrected=%0d framing_losses=%0d windows_dropped=%0d bits_flipped=%0d",
           when, lane_ba.mon.rx_fec_corrected, lane_ba.mon.rx_fec_uncorrected,
           lane_ba.mon.rx_framing_losses, lane_ba.mon.rx_fec_dropped, lane_ba.bits_flipped);
endfunction

// One phase of traffic both ways: AXI from each die beside the measured streams
task automatic fec_traffic(input int packets, input int axi_count, output real pct_ab,
                           output real pct_ba);
  bit ok;
  random_axi(1, axi_count, REGION_RANDOM, 1 << 20, 40, 15);
  random_axi(0, axi_count, REGION_RANDOM + 48'h100_0000, 1 << 20, 40, 15);
  stream_both_ways(packets, pct_ab, pct_ba);
  drain(DRAIN_CYCLES, ok);
endtask

// Random bit errors from reset on: training at x16, then the goodput under errors against the
// error-free phase that follows on the same link
task automatic test_fec_ber();
  bit ok;
  int packets = 240;
  int axi_count = 48;
  real noisy_ab;
  real noisy_ba;
  real clean_ab;
  real clean_ba;
  real goodput;
  real rate;
  logic [31:0] status_a;
  logic [31:0] status_b;
  link_counters_t noisy_a;
  link_counters_t noisy_b;
  fec_counters_t fec_a_counters;
  fec_counters_t fec_b_counters;
  void'($value$plusargs("PACKETS=%d", packets));
  watchdog_cycles = 300000 + longint'(packets) * 64 * 10;
  fec_start();
  if (ber == 0.0) set_ber(FEC_BER_DEFAULT);
  rate = ber;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  die_a.apb.apb_read(CD_LINK_STS, status_a);
  die_b.apb.apb_read(CD_LINK_STS, status_b);
  $display("RESULT fec_ber trained CD_LINK_STS A %h B %h", status_a, status_b);
  // Only the target rate asks for x16, higher rates are judged on delivery alone
  if (rate <= FEC_BER_TARGET_MAX && (status_a[5:4] != 2'd0 || status_a[7:6] != 2'd0 ||
                                     status_b[5:4] != 2'd0 || status_b[7:6] != 2'd0))
    tb_error($sformatf("trained under bit errors at %h/%h, expected x16 both ways", status_a,
                       status_b));
  print_fec_model("after training");

  fec_traffic(packets, axi_count, noisy_ab, noisy_ba);
  read_link_counters(0, noisy_a);
  read_link_counters(1, noisy_b);
  read_fec_counters(0, fec_a_counters);
  read_fec_counters(1, fec_b_counters);
  print_fec_model("under errors");

  // Errors stop, and whatever is still on the wire drains before the error-free phase
  set_ber(0.0);
  wait_lclk(2 * lane_delay + 200);
  fec_traffic(packets, axi_count, clean_ab, clean_ba);

  goodput = percent(noisy_ab + noisy_ba, clean_ab + clean_ba);
  $display("RESULT fec_ber goodput_pct=%0.1f target=%s ber=%g noisy_pct=%0.1f/%0.1f clean_pct=%0.1f/%0.1f",
           goodput, rate <= FEC_BER_TARGET_MAX ? $sformatf("%0d", FEC_GOODPUT_TARGET) : "none",
           rate, noisy_ab, noisy_ba, clean_ab, clean_ba);
  $display("RESULT fec_ber CD_FEC_CORR=%0d/%0d CD_FEC_UNCORR=%0d/%0d (B/A, errors phase end)",
           fec_b_counters.corrected, fec_a_counters.corrected, fec_b_counters.uncorrected,
           fec_a_counters.uncorrected);
  $display("RESULT fec_ber replays=%0d/%0d (monitor %0d/%0d) retrains=%0d/%0d (monitor %0d/%0d) crc_errors=%0d/%0d naks_rx=%0d/%0d (A/B)",
           noisy_a.replays, noisy_b.replays, lane_ab.mon.replays, lane_ba.mon.replays,
           noisy_a.retrains, noisy_b.retrains, monitor_retrains(0), monitor_retrains(1),
           noisy_a.crc_errors, noisy_b.crc_errors, noisy_a.naks_rx, noisy_b.naks_rx);

  if (lane_ab.mon.rx_fec_corrected == 0 || lane_ba.mon.rx_fec_corrected == 0)
    tb_error("no symbol was corrected in one direction, so the figure measures nothing");
  if (rate <= FEC_BER_TARGET_MAX) begin
    if (goodput < real'(FEC_GOODPUT_TARGET))
      tb_error($sformatf("goodput under bit errors %0.1f percent of the error-free FEC figure, target %0d",
                         goodput, FEC_GOODPUT_TARGET));
    if (noisy_a.retrains != 0 || noisy_b.retrains != 0 || monitor_retrains(0) != 0 ||
        monitor_retrains(1) != 0)
      tb_error($sformatf("retrains under bit errors at %g: %0d/%0d", rate, noisy_a.retrains,
                         noisy_b.retrains));
  end
endtask

// A lone data flit with one bit error in its type byte, in each direction twice
task automatic test_fec_type_err();
  bit ok;
  fec_start();
  set_ber(0.0);
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  wait_lclk(2000);
  for (int round = 0; round < 4; round++) begin
    bit from_b = round % 2;
    link_counters_t tx_before;
    link_counters_t rx_before;
    link_counters_t tx_after;
    link_counters_t rx_after;
    fec_counters_t fec_before;
    fec_counters_t fec_after;
    int unsigned model_before = from_b ? lane_ba.mon.rx_fec_corrected : lane_ab.mon.rx_fec_corrected;
    int unsigned model_after;
    int unsigned replays_before = from_b ? lane_ba.mon.replays : lane_ab.mon.replays;
    int unsigned writes_before = from_b ? axi_ba.writes_checked : axi_ab.writes_checked;
    read_link_counters(from_b, tx_before);
    read_link_counters(!from_b, rx_before);
    read_fec_counters(!from_b, fec_before);

    if (from_b) begin
      lane_ba.mon.type_error = 1;
      die_b.axi.axi_write(8'(round), REGION_BASIC + 48'(round * 4096), 0, 3, BURST_INCR);
    end else begin
      lane_ab.mon.type_error = 1;
      die_a.axi.axi_write(8'(round), REGION_BASIC + 48'(round * 4096), 0, 3, BURST_INCR);
    end
    drain(DRAIN_CYCLES, ok);
    wait_lclk(2000);

    read_link_counters(from_b, tx_after);
    read_link_counters(!from_b, rx_after);
    read_fec_counters(!from_b, fec_after);
    model_after = from_b ? lane_ba.mon.rx_fec_corrected : lane_ab.mon.rx_fec_corrected;
    $display("RESULT fec_type_err round=%0d from=%s CD_FEC_CORR %0d->%0d CD_REPLAYS %0d->%0d CD_NAKS_RX %0d->%0d CD_NAKS_TX %0d->%0d CD_CRC_ERRS %0d->%0d model_corrected %0d->%0d",
             round, from_b ? "B" : "A", fec_before.corrected, fec_after.corrected,
             tx_before.replays, tx_after.replays, tx_before.naks_rx, tx_after.naks_rx,
             rx_before.naks_tx, rx_after.naks_tx, rx_before.crc_errors, rx_after.crc_errors,
             model_before, model_after);
    if ((from_b ? lane_ba.mon.type_errors_made : lane_ab.mon.type_errors_made) != round / 2 + 1)
      tb_error("the type byte error was not placed");
    if ((from_b ? axi_ba.writes_checked : axi_ab.writes_checked) != writes_before + 1)
      tb_error("the write of the damaged flit was not delivered once");
    if (fec_after.corrected != fec_before.corrected + 1)
      tb_error($sformatf("CD_FEC_CORR went from %0d to %0d, expected one more", fec_before.corrected,
                         fec_after.corrected));
    if (model_after != model_before + 1)
      tb_error($sformatf("the far receiver model corrected %0d symbols, expected one",
                         model_after - model_before));
    if (fec_after.uncorrected != fec_before.uncorrected)
      tb_error("CD_FEC_UNCORR moved on a single bit error");
    if (tx_after.replays != tx_before.replays ||
        (from_b ? lane_ba.mon.replays : lane_ab.mon.replays) != replays_before)
      tb_error("a replay followed a corrected type byte");
    if (tx_after.naks_rx != tx_before.naks_rx || rx_after.naks_tx != rx_before.naks_tx)
      tb_error("a NAK followed a corrected type byte");
    if (rx_after.crc_errors != rx_before.crc_errors)
      tb_error("CD_CRC_ERRS moved on a corrected type byte");
  end
endtask

// CD_FEC_CORR and CD_FEC_UNCORR against the far receiver models under directed damage: single
// symbol errors in up to eight codewords of a flit, and flits with two errors in one codeword
task automatic test_reg_counters_fec();
  bit ok;
  link_counters_t a;
  link_counters_t b;
  fec_counters_t fec_a_counters;
  fec_counters_t fec_b_counters;
  fec_start();
  set_ber(0.0);
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int round = 0; round < 8; round++) begin
    start_mixed_traffic(20, 2, 2);
    wait_lclk(300);
    lane_ab.mon.symbol_codewords = 1 + round;
    lane_ba.mon.symbol_codewords = 8 - round;
    lane_ab.mon.symbol_flits = 6;
    lane_ba.mon.symbol_flits = 6;
    while (lane_ab.mon.symbol_flits > 0 || lane_ba.mon.symbol_flits > 0) wait_lclk(16);
    // An uncorrectable flit in every other round, in one direction at a time
    if (round % 2) begin
      lane_ab.mon.uncorrectable = 1;
      lane_ab.mon.corrupt_kind = 1;
    end else if (round % 4 == 2) begin
      lane_ba.mon.uncorrectable = 1;
      lane_ba.mon.corrupt_kind = 1;
    end
    drain(DRAIN_CYCLES, ok);
    if (!ok) return;
    lane_ab.mon.uncorrectable = 0;
    lane_ba.mon.uncorrectable = 0;
    wait_lclk(1000);
  end
  wait_lclk(2000);
  read_fec_counters(0, fec_a_counters);
  read_fec_counters(1, fec_b_counters);
  print_fec_model("directed");
  $display("RESULT reg_counters_fec injected A->B: symbols %0d uncorrectable %0d; B->A: symbols %0d uncorrectable %0d",
           lane_ab.mon.symbols_made, lane_ab.mon.uncorrectable_made, lane_ba.mon.symbols_made,
           lane_ba.mon.uncorrectable_made);
  compare_counter("B", "CD_FEC_CORR", fec_b_counters.corrected, lane_ab.mon.rx_fec_corrected);
  compare_counter("B", "CD_FEC_UNCORR", fec_b_counters.uncorrected, lane_ab.mon.rx_fec_uncorrected);
  compare_counter("A", "CD_FEC_CORR", fec_a_counters.corrected, lane_ba.mon.rx_fec_corrected);
  compare_counter("A", "CD_FEC_UNCORR", fec_a_counters.uncorrected, lane_ba.mon.rx_fec_uncorrected);

  // Only the directed damage reached the lanes, so the models saw exactly what was injected
  if (lane_ab.mon.rx_fec_corrected != lane_ab.mon.symbols_made ||
      lane_ba.mon.rx_fec_corrected != lane_ba.mon.symbols_made ||
      lane_ab.mon.rx_fec_uncorrected != lane_ab.mon.uncorrectable_made ||
      lane_ba.mon.rx_fec_uncorrected != lane_ba.mon.uncorrectable_made)
    tb_error("the far receiver models' counts differ from the damage injected");
  if (lane_ab.mon.uncorrectable_made == 0 || lane_ba.mon.uncorrectable_made == 0)
    tb_error("no uncorrectable flit was sent in one direction");
  check_retry_counters(a, b);
endtask

// Width steps of one direction under the width policy, as in width_pairs, with one bit error
// in byte 0 of an idle lane-0 word around every width switch in both directions
task automatic test_fec_width_flip();
  bit ok;
  link_counters_t before_a;
  link_counters_t before_b;
  link_counters_t after_a;
  link_counters_t after_b;
  fec_counters_t fec_a_counters;
  fec_counters_t fec_b_counters;
  int unsigned narrow_landed[2];
  int unsigned pre_landed[2];
  int narrow_switches[2];
  fec_start();
  set_ber(0.0);
  reset_both();
  keep_narrow_width();
  die_a.apb.apb_write(CD_WPOL_CFG, 32'd512);
  die_b.apb.apb_write(CD_WPOL_CFG, 32'd512);
  die_a.apb.apb_write(CD_WPOL_THR, WPOL_NEVER);
  die_b.apb.apb_write(CD_WPOL_THR, WPOL_NEVER);
  bring_up(WIDTH_X16 | SPARE_EN | WPOL_EN, ok);
  if (!ok) return;
  read_link_counters(0, before_a);
  read_link_counters(1, before_b);
  lane_ab.mon.phase_flip = 1;
  lane_ba.mon.phase_flip = 1;
  switch_watch_start();

  for (int direction = 0; direction < 2; direction++) begin
    automatic bit from_b = direction[0];
    if (from_b) begin
      die_a.apb.apb_write(CD_WPOL_THR, WPOL_NEVER);
      die_b.apb.apb_write(CD_WPOL_THR, 32'h0050_0C1E);
    end else die_a.apb.apb_write(CD_WPOL_THR, 32'h0050_0C1E);
    width_pair_phase(from_b, "backlog", 0, 0, 16);
    width_pair_phase(from_b, "medium from x16", 90, 44, 8);
    width_pair_phase(from_b, "light from x8", 400, 10, 4);
    width_pair_phase(from_b, "medium from x4", 90, 44, 8);
    width_pair_phase(from_b, "backlog from x8", 0, 0, 16);
    width_pair_phase(from_b, "light from x16", 400, 10, 4);
    width_pair_phase(from_b, "backlog from x4", 0, 0, 16);
    drain(DRAIN_CYCLES, ok);
  end
  lane_ab.mon.phase_flip = 0;
  lane_ba.mon.phase_flip = 0;
  wait_lclk(500);
  switch_watch_stop();
  switch_judge("fec_width_flip", narrow_switches);
  read_link_counters(0, after_a);
  read_link_counters(1, after_b);
  read_fec_counters(0, fec_a_counters);
  read_fec_counters(1, fec_b_counters);

  for (int direction = 0; direction < 2; direction++) begin
    narrow_landed[direction] = 0;
    pre_landed[direction] = 0;
    for (int w = 0; w < 3; w++) begin
      int unsigned switches = direction ? lane_ba.mon.phase_switches[w] : lane_ab.mon.phase_switches[w];
      int unsigned made = direction ? lane_ba.mon.phase_flips_made[w] : lane_ab.mon.phase_flips_made[w];
      int unsigned landed = direction ? lane_ba.mon.phase_flips_landed[w] : lane_ab.mon.phase_flips_landed[w];
      int unsigned missed = direction ? lane_ba.mon.phase_missed[w] : lane_ab.mon.phase_missed[w];
      int unsigned pre_made = direction ? lane_ba.mon.pre_flips_made[w] : lane_ab.mon.pre_flips_made[w];
      int unsigned pre_hit = direction ? lane_ba.mon.pre_flips_landed[w] : lane_ab.mon.pre_flips_landed[w];
      int unsigned pre_missed = direction ? lane_ba.mon.pre_missed[w] : lane_ab.mon.pre_missed[w];
      int idle_max = direction ? lane_ba.mon.phase_idle_max[w] : lane_ab.mon.phase_idle_max[w];
      $display("RESULT fec_width_flip %s to x%0d: switches=%0d before SYNC flips=%0d landed=%0d missed=%0d, after SYNC flips=%0d landed=%0d missed=%0d, longest idle run after SYNC=%0d",
               direction ? "B->A" : "A->B", 16 >> w, switches, pre_made, pre_hit, pre_missed, made,
               landed, missed, idle_max);
      if (w != 0) narrow_landed[direction] += landed + pre_hit;
      pre_landed[direction] += pre_hit;
      if (missed != 0 || pre_missed != 0 || landed != made || pre_hit != pre_made)
        tb_error($sformatf("fec_width_flip seed %0d: %s to x%0d, flips before SYNC %0d landed %0d missed %0d, after SYNC %0d landed %0d missed %0d, expected every flip made and landed",
                           seed, direction ? "B->A" : "A->B", 16 >> w, pre_made, pre_hit,
                           pre_missed, made, landed, missed));
      if (w != 0 && (landed == 0 || pre_hit == 0))
        tb_error($sformatf("fec_width_flip seed %0d: %s to x%0d, %0d flips landed before the switch SYNC and %0d after it, expected at least one each",
                           seed, direction ? "B->A" : "A->B", 16 >> w, pre_hit, landed));
    end
  end
  $display("RESULT fec_width_flip A: CD_RETRAINS %0d->%0d, CD_REPLAYS +%0d, CD_CRC_ERRS +%0d, CD_NAKS_TX +%0d; B: CD_RETRAINS %0d->%0d, CD_REPLAYS +%0d, CD_CRC_ERRS +%0d, CD_NAKS_TX +%0d",
           before_a.retrains, after_a.retrains, after_a.replays - before_a.replays,
           after_a.crc_errors - before_a.crc_errors, after_a.naks_tx - before_a.naks_tx,
           before_b.retrains, after_b.retrains, after_b.replays - before_b.replays,
           after_b.crc_errors - before_b.crc_errors, after_b.naks_tx - before_b.naks_tx);
  $display("RESULT fec_width_flip CD_FEC_CORR A %0d (model %0d) B %0d (model %0d), CD_FEC_UNCORR A %0d B %0d",
           fec_a_counters.corrected, lane_ba.mon.rx_fec_corrected, fec_b_counters.corrected,
           lane_ab.mon.rx_fec_corrected, fec_a_counters.uncorrected, fec_b_counters.uncorrected);

  // Without a flip that reached a narrow-width change the run shows nothing
  if (narrow_landed[0] == 0 || narrow_landed[1] == 0)
    tb_error($sformatf("no type byte flip reached the receiver around a change to x8 or x4 (A->B %0d, B->A %0d)",
                       narrow_landed[0], narrow_landed[1]));
  if (after_a.retrains != before_a.retrains || after_b.retrains != before_b.retrains)
    tb_error($sformatf("CD_RETRAINS moved after type byte flips at width switches: A %0d->%0d, B %0d->%0d",
                       before_a.retrains, after_a.retrains, before_b.retrains, after_b.retrains));
  if (after_a.crc_errors != before_a.crc_errors || after_b.crc_errors != before_b.crc_errors ||
      after_a.naks_tx != before_a.naks_tx || after_b.naks_tx != before_b.naks_tx ||
      after_a.replays != before_a.replays || after_b.replays != before_b.replays)
    tb_error("a CRC error, NAK or replay followed a single bit error in an idle word at a width change");

  // Before the switch SYNC the receiver may read the word at the old or the new width, and only
  // one of them opens a window, so each such flip may or may not add a corrected symbol
  check_range("A CD_FEC_CORR", fec_a_counters.corrected,
              longint'(lane_ba.mon.rx_fec_corrected) - longint'(pre_landed[1]),
              longint'(lane_ba.mon.rx_fec_corrected) + longint'(pre_landed[1]));
  check_range("B CD_FEC_CORR", fec_b_counters.corrected,
              longint'(lane_ab.mon.rx_fec_corrected) - longint'(pre_landed[0]),
              longint'(lane_ab.mon.rx_fec_corrected) + longint'(pre_landed[0]));
  check_range("A CD_FEC_UNCORR", fec_a_counters.uncorrected, 0, 0);
  check_range("B CD_FEC_UNCORR", fec_b_counters.uncorrected, 0, 0);
endtask

// SLEEP and wake from die A, with one bit error in the count field of a MARKER word in every
// other wake, both directions
localparam int MARKER_ROUNDS = 6;

task automatic fec_wake_active(output longint unsigned active_a, output longint unsigned active_b);
  bit ok_a;
  bit ok_b;
  fork
    begin
      die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok_a);
      active_a = lclk_cycle;
    end
    begin
      die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok_b);
      active_b = lclk_cycle;
    end
  join
endtask

task automatic test_fec_marker_flip();
  bit ok;
  bit accepted;
  logic [31:0] retrains_a;
  logic [31:0] retrains_b;
  logic [31:0] retrains_a_after;
  logic [31:0] retrains_b_after;
  longint wake_sum[2] = '{0, 0};
  longint settle_sum[2] = '{0, 0};
  int wakes[2] = '{0, 0};
  int run_sum[2] = '{0, 0};
  int flipped_rounds = 0;
  logic [31:0] status;
  fec_start();
  set_ber(0.0);
  for (int p = 0; p < 18; p++) begin
    lane_ab.skew[p] = $urandom % 5;
    lane_ba.skew[p] = $urandom % 5;
  end
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  die_a.apb.apb_read(CD_RETRAINS, retrains_a);
  die_b.apb.apb_read(CD_RETRAINS, retrains_b);

  for (int round = 0; round < MARKER_ROUNDS; round++) begin
    bit flip = round % 2 == 1;
    longint unsigned wake_start;
    longint unsigned active_a;
    longint unsigned active_b;
    longint unsigned wake_cycles;
    longint settle_a;
    longint settle_b;
    die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 1024);
    die_b.stream_src.stream_send(8'd2, 8'd1, 8'd0, 1024);
    die_a.axi.axi_write(8'(round), REGION_BASIC + 48'(round * 4096), 0, 3, BURST_INCR);
    drain(DRAIN_CYCLES, ok);
    if (!ok) return;
    wait_lclk(300);
    die_a.qchan_request(SLEEP, 20000, accepted);
    if (!accepted) begin
      tb_error($sformatf("SLEEP denied in round %0d", round));
      return;
    end
    wait_lclk(500);

    if (flip) begin
      lane_ab.mon.marker_lane = $urandom % 16;
      lane_ba.mon.marker_lane = $urandom % 16;
      lane_ab.mon.marker_index = 2 + $urandom % 4;
      lane_ba.mon.marker_index = 2 + $urandom % 4;
      lane_ab.mon.marker_flip = 1;
      lane_ba.mon.marker_flip = 1;
      flipped_rounds++;
    end
    die_a.apb.apb_read(CD_LINK_STS, status);
    if (status[0])
      tb_error($sformatf("round %0d: CD_LINK_STS %h reads ACTIVE in SLEEP, so the wake time means nothing",
                         round, status));
    wake_start = lclk_cycle;
    die_a.qch.withdraw(20000);
    fec_wake_active(active_a, active_b);
    wake_cycles = (active_a > active_b ? active_a : active_b) - wake_start;
    settle_a = longint'(active_a) - longint'(lane_ba.mon.marker_sync_cycle);
    settle_b = longint'(active_b) - longint'(lane_ab.mon.marker_sync_cycle);
    wake_sum[flip] += longint'(wake_cycles);
    settle_sum[flip] += settle_a + settle_b;
    wakes[flip]++;
    run_sum[flip] += lane_ab.mon.marker_run + lane_ba.mon.marker_run;
    $display("RESULT fec_marker_flip round=%0d flip=%0d wake_to_active=%0d (A %0d B %0d) sync_to_active A %0d B %0d marker_run A->B %0d cycles %0d words, B->A %0d cycles %0d words",
             round, flip, wake_cycles, active_a - wake_start, active_b - wake_start, settle_a, settle_b,
             lane_ab.mon.marker_run, lane_ab.mon.marker_words, lane_ba.mon.marker_run,
             lane_ba.mon.marker_words);
    if (lane_ab.mon.marker_flip || lane_ba.mon.marker_flip)
      tb_error($sformatf("round %0d: the MARKER run ended before the word chosen for the flip", round));
    lane_ab.mon.marker_flip = 0;
    lane_ba.mon.marker_flip = 0;
  end
  drain(DRAIN_CYCLES, ok);
  wait_lclk(500);
  die_a.apb.apb_read(CD_RETRAINS, retrains_a_after);
  die_b.apb.apb_read(CD_RETRAINS, retrains_b_after);

  // The restart itself is inside the receiver. We take the time from the far SYNC to ACTIVE
  // with a flip against the same without one, to the resolution of a register poll.
  $display("RESULT fec_marker_flip deskew_restart_cycles=%0d sync_to_active_mean clean %0d flipped %0d wake_mean clean %0d flipped %0d marker_run_mean clean %0d flipped %0d",
           settle_sum[1] / (2 * wakes[1]) - settle_sum[0] / (2 * wakes[0]),
           settle_sum[0] / (2 * wakes[0]), settle_sum[1] / (2 * wakes[1]),
           wake_sum[0] / wakes[0], wake_sum[1] / wakes[1], run_sum[0] / (2 * wakes[0]),
           run_sum[1] / (2 * wakes[1]));
  $display("RESULT fec_marker_flip flips A->B %0d landed %0d, B->A %0d landed %0d, CD_RETRAINS A %0d->%0d B %0d->%0d",
           lane_ab.mon.marker_flips_made, lane_ab.mon.marker_flips_landed,
           lane_ba.mon.marker_flips_made, lane_ba.mon.marker_flips_landed, retrains_a,
           retrains_a_after, retrains_b, retrains_b_after);
  if (lane_ab.mon.marker_flips_landed != flipped_rounds ||
      lane_ba.mon.marker_flips_landed != flipped_rounds)
    tb_error($sformatf("%0d MARKER flips wanted in each direction, %0d and %0d reached the receiver",
                       flipped_rounds, lane_ab.mon.marker_flips_landed,
                       lane_ba.mon.marker_flips_landed));
  if (retrains_a_after != retrains_a || retrains_b_after != retrains_b)
    tb_error($sformatf("CD_RETRAINS moved after MARKER count flips: A %0d->%0d, B %0d->%0d",
                       retrains_a, retrains_a_after, retrains_b, retrains_b_after));
endtask

task automatic run_fec_test(input string name, output bit found);
  found = 1;
  case (name)
    "fec_ber": fork test_fec_ber(); join
    "fec_type_err": fork test_fec_type_err(); join
    "reg_counters_fec": fork test_reg_counters_fec(); join
    "fec_width_flip": fork test_fec_width_flip(); join
    "fec_marker_flip": fork test_fec_marker_flip(); join
    default: found = 0;
  endcase
endtask
