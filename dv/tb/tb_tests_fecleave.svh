// FEC counters of a die that leaves ACTIVE first

// No damage is sent for this many cycles (plus a seed-chosen part) before RETRAIN is written
localparam int LEAVE_QUIET = 256;
// Cycles a damaged flit may take at the transmitter, queued flips included
localparam int LEAVE_FLIT_TAIL = 8;
localparam logic [31:0] PWR_CFG_NO_STANDBY = 32'h0010_0002;
// Without the quiet spell, windows that reach B's pins this many cycles before its transmitter
// stops may count or not, as long as the counted ones are the earliest
localparam int LEAVE_ZONE = 64;

typedef struct {
  int unsigned windows;
  int unsigned crc_errors;
  int unsigned symbols;
  int unsigned uncorrected;
} window_sums_t;

function automatic window_sums_t lane_window_sums(bit from_b, longint unsigned first,
                                                  longint unsigned last);
  window_sums_t sums;
  if (from_b)
    lane_ba.mon.window_sums(first, last, sums.windows, sums.crc_errors, sums.symbols,
                            sums.uncorrected);
  else
    lane_ab.mon.window_sums(first, last, sums.windows, sums.crc_errors, sums.symbols,
                            sums.uncorrected);
  return sums;
endfunction

function automatic string sums_text(window_sums_t sums);
  return $sformatf("windows %0d crc %0d symbols %0d uncorrectable %0d", sums.windows,
                   sums.crc_errors, sums.symbols, sums.uncorrected);
endfunction

function automatic void leave_damage(bit on_ab, bit on_ba, int codewords, real rate);
  lane_ab.mon.symbol_codewords = codewords;
  lane_ba.mon.symbol_codewords = codewords;
  lane_ab.mon.symbol_flits = on_ab ? 1 << 30 : 0;
  lane_ba.mon.symbol_flits = on_ba ? 1 << 30 : 0;
  lane_ab.mon.uncorrectable = on_ab;
  lane_ba.mon.uncorrectable = on_ba;
  lane_ab.mon.fer = on_ab ? rate : 0.0;
  lane_ba.mon.fer = on_ba ? rate : 0.0;
endfunction

// B's counters against the windows before the zone plus the earliest windows of the zone, the
// same ones in all three counters
function automatic void check_fec_zone(logic [31:0] crc_errors, fec_counters_t counters,
                                       window_sums_t earlier, window_sums_t zone,
                                       longint unsigned zone_first, longint unsigned zone_last);
  int taken = -1;
  if (crc_errors >= earlier.crc_errors && counters.corrected >= earlier.symbols &&
      counters.uncorrected >= earlier.uncorrected)
    taken = lane_ab.mon.window_prefix(zone_first, zone_last, crc_errors - earlier.crc_errors,
                                      counters.corrected - earlier.symbols,
                                      counters.uncorrected - earlier.uncorrected);
  $display("RESULT fec_count_leave die=B CD_CRC_ERRS=%0d CD_FEC_CORR=%0d CD_FEC_UNCORR=%0d, before the zone %s, zone %s, zone windows taken %0d",
           crc_errors, counters.corrected, counters.uncorrected, sums_text(earlier),
           sums_text(zone), taken);
  if (taken < 0)
    report_mismatch("die B counters after the retrain",
                    $sformatf("CRC %0d, CORR %0d, UNCORR %0d plus the sums of the same first windows of the zone (%s)",
                              earlier.crc_errors, earlier.symbols, earlier.uncorrected,
                              sums_text(zone)),
                    $sformatf("CD_CRC_ERRS %0d CD_FEC_CORR %0d CD_FEC_UNCORR %0d", crc_errors,
                              counters.corrected, counters.uncorrected));
endfunction

// Register values of one die against the windows the testbench expects it to count
function automatic void check_fec_leave(bit on_b, logic [31:0] crc_errors,
                                        fec_counters_t counters, window_sums_t expected,
                                        string which);
  string die = on_b ? "B" : "A";
  $display("RESULT fec_count_leave die=%s CD_CRC_ERRS=%0d expected=%0d CD_FEC_CORR=%0d expected=%0d CD_FEC_UNCORR=%0d expected=%0d (%s)",
           die, crc_errors, expected.crc_errors, counters.corrected, expected.symbols,
           counters.uncorrected, expected.uncorrected, which);
  if (crc_errors != expected.crc_errors)
    report_mismatch($sformatf("die %s CD_CRC_ERRS after the retrain, %s", die, which),
                    $sformatf("%0d", expected.crc_errors), $sformatf("%0d", crc_errors));
  if (counters.corrected != expected.symbols)
    report_mismatch($sformatf("die %s CD_FEC_CORR after the retrain, %s", die, which),
                    $sformatf("%0d", expected.symbols), $sformatf("%0d", counters.corrected));
  if (counters.uncorrected != expected.uncorrected)
    report_mismatch($sformatf("die %s CD_FEC_UNCORR after the retrain, %s", die, which),
                    $sformatf("%0d", expected.uncorrected), $sformatf("%0d", counters.uncorrected));
endfunction

// FEC on at x16 with traffic both ways and symbol damage on both directions, then RETRAIN written
// on die B at a seed-chosen time after a quiet spell. Once B's transmitter stops, A's flits are
// damaged again until A stops too. B counts only the windows from before the quiet spell, and A
// every window B sent.
task automatic test_fec_count_leave();
  bit ok;
  int waited;
  int codewords = 1 + int'(seed % 8);
  int damage_cycles = 2000 + int'($urandom % 4000);
  int quiet_cycles = LEAVE_QUIET + int'($urandom % 64);
  int skew_max = 0;
  bit band = !$test$plusargs("NO_BAND");
  longint unsigned zone_first;
  window_sums_t zone_b;
  int unsigned b_exits;
  int unsigned a_exits;
  int unsigned trainings_ab;
  int unsigned trainings_ba;
  longint unsigned quiet_start;
  longint unsigned band_start;
  longint unsigned write_cycle;
  longint unsigned b_stop;
  longint unsigned after_first;
  logic [31:0] crc_errors[2];
  logic [31:0] retrains[2];
  fec_counters_t counters[2];
  window_sums_t before_b;
  window_sums_t band_b;
  window_sums_t after_b;
  window_sums_t all_a;
  window_sums_t band_a;

  fec_start();
  set_ber(0.0);
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  // STANDBY would also stop B's transmitter, so it is kept off
  write_reg(0, CD_PWR_CFG, PWR_CFG_NO_STANDBY);
  write_reg(1, CD_PWR_CFG, PWR_CFG_NO_STANDBY);
  for (int l = 0; l < 18; l++) if (lane_ab.skew[l] > skew_max) skew_max = lane_ab.skew[l];
  trainings_ab = lane_ab.mon.trainings;
  trainings_ba = lane_ba.mon.trainings;
  lane_ab.mon.log_windows = 1;
  lane_ba.mon.log_windows = 1;
  start_link_traffic(48);
  wait_lclk(300);

  // Symbol errors in every data flit both ways, two in one codeword of 5 percent of the flits
  leave_damage(1, 1, codewords, 0.05);
  waited = 0;
  while (waited < damage_cycles) begin
    if (sources_idle()) start_link_traffic(16);
    wait_lclk(16);
    waited += 16;
  end

  // Quiet spell, then RETRAIN on B
  if (band) leave_damage(0, 0, codewords, 0.0);
  else quiet_cycles = 0;
  quiet_start = lane_ab.mon.cycle;
  band_start = quiet_start + LEAVE_FLIT_TAIL;
  start_link_traffic(16);
  wait_lclk(quiet_cycles);
  if (lane_ab.mon.rx_retrain_requests != 0 || lane_ba.mon.rx_retrain_requests != 0 ||
      lane_ab.mon.trainings != trainings_ab || lane_ba.mon.trainings != trainings_ba) begin
    report_mismatch("link before the RETRAIN write", "no retrain since training",
                    $sformatf("%0d/%0d error runs, %0d/%0d new trainings (A->B/B->A)",
                              lane_ab.mon.rx_retrain_requests, lane_ba.mon.rx_retrain_requests,
                              lane_ab.mon.trainings - trainings_ab,
                              lane_ba.mon.trainings - trainings_ba));
    return;
  end
  b_exits = lane_ba.mon.data_exits;
  a_exits = lane_ab.mon.data_exits;
  write_cycle = lane_ab.mon.cycle;
  fork
    write_reg(1, CD_LINK_CTRL, RETRAIN);
    begin
      // A's flits are damaged again from the cycle B's transmitter stops
      waited = 0;
      while (lane_ba.mon.data_exits == b_exits && waited < 4000) begin
        wait_lclk(1);
        waited++;
      end
      if (lane_ba.mon.data_exits != b_exits) leave_damage(1, 0, codewords, 0.3);
    end
  join
  if (lane_ba.mon.data_exits == b_exits) begin
    report_mismatch("B's transmitter after RETRAIN on B", "out of data mode within 4000 cycles",
                    "still in data mode");
    leave_damage(0, 0, codewords, 0.0);
    return;
  end
  b_stop = lane_ba.mon.data_exit_cycle;
  waited = 0;
  while (lane_ab.mon.data_exits == a_exits && waited < TRAIN_CYCLES) begin
    wait_lclk(1);
    waited++;
  end
  leave_damage(0, 0, codewords, 0.0);
  $display("RESULT fec_count_leave codewords=%0d damage=%0d quiet=%0d RETRAIN write at cycle %0d, B stopped at %0d, A stopped at %0d",
           codewords, damage_cycles, quiet_cycles, write_cycle, b_stop,
           lane_ab.mon.data_exits != a_exits ? lane_ab.mon.data_exit_cycle : 0);
  if (lane_ab.mon.data_exits == a_exits)
    report_mismatch("A's transmitter after B left ACTIVE", "out of data mode", "still in data mode");

  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  if (ok) die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  if (!ok) begin
    report_mismatch("retrain after RETRAIN on B", "both dies ACTIVE", "not ACTIVE");
    return;
  end
  drain(DRAIN_CYCLES, ok);
  wait_lclk(500);
  for (int d = 0; d < 2; d++) begin
    read_reg(d, CD_CRC_ERRS, crc_errors[d]);
    read_reg(d, CD_RETRAINS, retrains[d]);
    read_fec_counters(d, counters[d]);
  end

  // A window from A reaches B's pins lane delay plus skew plus one cycle after its last word
  // leaves A. Windows that arrive after B's transmitter stopped count at B in nothing.
  after_first = b_stop - longint'(lane_ab.delay);
  if (!band) band_start = after_first - longint'(skew_max + LEAVE_ZONE);
  zone_first = band_start;
  before_b = lane_window_sums(0, 0, band_start - 1);
  band_b = lane_window_sums(0, band_start, after_first - 1);
  after_b = lane_window_sums(0, after_first, lane_ab.mon.cycle);
  all_a = lane_window_sums(1, 0, lane_ba.mon.cycle);
  band_a = lane_window_sums(1, band ? band_start : lane_ba.mon.cycle + 1, lane_ba.mon.cycle);
  zone_b = band_b;
  $display("RESULT fec_count_leave A->B before the band (last arrival %0d cycles before B stopped): %s",
           longint'(b_stop) - longint'(band_start - 1 + lane_ab.delay + skew_max + 1),
           sums_text(before_b));
  $display("RESULT fec_count_leave A->B band: %s", sums_text(band_b));
  $display("RESULT fec_count_leave A->B after B stopped: %s", sums_text(after_b));
  $display("RESULT fec_count_leave B->A all: %s, from the band on: %s", sums_text(all_a),
           sums_text(band_a));
  $display("RESULT fec_count_leave CD_RETRAINS A %0d B %0d", retrains[0], retrains[1]);

  // The case holds only with a clean band and damaged windows after B stopped
  if (band && (band_b.crc_errors != 0 || band_b.symbols != 0 || band_b.uncorrected != 0) ||
      band_a.crc_errors != 0 || band_a.symbols != 0 || band_a.uncorrected != 0)
    report_mismatch("guard band around B leaving ACTIVE", "no damaged window",
                    $sformatf("A->B %s, B->A %s", sums_text(band_b), sums_text(band_a)));
  if (after_b.symbols == 0 && after_b.uncorrected == 0)
    report_mismatch("windows from A after B stopped", "some with symbol errors",
                    sums_text(after_b));
  if (before_b.uncorrected == 0 || all_a.uncorrected == 0)
    report_mismatch("damage before the band", "uncorrectable windows both ways",
                    $sformatf("A->B %s, B->A %s", sums_text(before_b), sums_text(all_a)));

  if (!band && zone_b.symbols == 0 && zone_b.uncorrected == 0)
    report_mismatch("windows from A in the zone before B stopped", "some with symbol errors",
                    sums_text(zone_b));
  if (band)
    check_fec_leave(1, crc_errors[1], counters[1], before_b, "windows from A before the band");
  else check_fec_zone(crc_errors[1], counters[1], before_b, zone_b, zone_first, after_first - 1);
  check_fec_leave(0, crc_errors[0], counters[0], all_a, "every window from B");
endtask
