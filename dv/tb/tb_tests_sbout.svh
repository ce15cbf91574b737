// Training across a sideband outage, and TRAIN written in SLEEP before the partner's link reset

// Frames of one die are lost from 2,000 to 12,000 cycles after TRAIN, for 5,000 to 40,000 cycles
localparam int OUTAGE_AT = 2000;
localparam int OUTAGE_AT_SPREAD = 10001;
localparam int OUTAGE_MIN = 5000;
localparam int OUTAGE_SPREAD = 35001;

// With +RETRAIN the loss starts 0 to 3,000 cycles after RETRAIN and lasts 8,000 to 30,000 cycles
localparam int OUTAGE_RETRAIN_AT_SPREAD = 3001;
localparam int OUTAGE_RETRAIN_MIN = 8000;
localparam int OUTAGE_RETRAIN_SPREAD = 22001;

// One training timeout and one whole training after the sideband is back
localparam int TRAIN_TIMEOUT_CYCLES = 32767;
localparam int OUTAGE_ACTIVE_LIMIT = TRAIN_TIMEOUT_CYCLES + TRAIN_CYCLES;

// SLEEP, then TRAIN on one die 500 to 3,000 cycles later, then the other die's link reset 200 to
// 2,000 cycles after that, held 100 to 1,000 cycles
localparam int SLEEP_TRAIN_AT = 500;
localparam int SLEEP_TRAIN_AT_SPREAD = 2501;
localparam int SLEEP_RESET_AT = 200;
localparam int SLEEP_RESET_AT_SPREAD = 1801;
localparam int SLEEP_RESET_MIN = 100;
localparam int SLEEP_RESET_SPREAD = 901;
// QACTIVE of the sleeping initiator is awaited this long before QREQn rises anyway
localparam int SLEEP_QACTIVE_WAIT = 4000;

function automatic void sbout_fail(string what, string expected, string seen);
  tb_error($sformatf("%s seed %0d: %s: expected %s, seen %s", test_name, seed, what, expected,
                     seen));
endfunction

// Die chosen by a plusarg (A or B) or else by the seed
function automatic bit sbout_pick(string plusarg);
  string value;
  if ($value$plusargs({plusarg, "=%s"}, value)) return value == "B";
  return 1'($urandom % 2);
endfunction

function automatic bit link_active(logic [31:0] status);
  return status[CD_STS_ACTIVE_BIT] === 1'b1 && status[3:1] === CD_LST_ACTIVE;
endfunction

// CD_LINK_STS of both dies read until both are ACTIVE or the deadline has passed, at least once.
// The cycle is that of the read that found both ACTIVE, or -1.
task automatic sbout_wait_both(input longint deadline, output longint cycle,
                               output logic [31:0] last_a, output logic [31:0] last_b);
  cycle = -1;
  last_a = '0;
  last_b = '0;
  do begin
    read_reg(0, CD_LINK_STS, last_a);
    read_reg(1, CD_LINK_STS, last_b);
    if (link_active(last_a) && link_active(last_b)) begin
      cycle = longint'(lclk_cycle);
      return;
    end
    wait_lclk(16);
  end while (longint'(lclk_cycle) < deadline);
endtask

// The sideband frames either way that carry training, for the log
task automatic sbout_print_frames(input realtime from_time);
  sb_ab.print_training(from_time);
  sb_ba.print_training(from_time);
endtask

// Traffic both ways on the trained link, checked by the reference models, and the link stays up
task automatic sbout_traffic(input string when);
  logic [31:0] status;
  bit ok;
  start_mixed_traffic(16, 2, 2);
  drain(DRAIN_CYCLES, ok);
  if (!ok) sbout_fail($sformatf("traffic %s", when), "all delivered", "not drained");
  for (int d = 0; d < 2; d++) begin
    read_reg(d, CD_LINK_STS, status);
    if (!link_active(status))
      sbout_fail($sformatf("die %s CD_LINK_STS after traffic %s", die_name(d), when), "ACTIVE",
                 $sformatf("%h", status));
  end
endtask

// TRAIN on A with frames of one die lost during training; +RETRAIN loses them during a retrain
task automatic test_train_sb_outage();
  longint written;
  realtime written_time;
  bit retrain = $test$plusargs("RETRAIN");
  bit lost_b;
  bit retrain_b;
  int outage_at;
  int outage_cycles;
  longint retrain_cycle;
  longint outage_start;
  longint outage_end;
  longint both_cycle;
  logic [31:0] status[2];
  logic [31:0] errors[2];
  logic [31:0] retrains[2];
  bit ok;
  watchdog_cycles = 400000;

  // Mostly B's frames, as in the fault report, and A's in one seed of four
  lost_b = $urandom % 4 != 0;
  retrain_b = 1'($urandom % 2);
  if (retrain) begin
    outage_at = int'($urandom % OUTAGE_RETRAIN_AT_SPREAD);
    outage_cycles = OUTAGE_RETRAIN_MIN + int'($urandom % OUTAGE_RETRAIN_SPREAD);
  end else begin
    outage_at = OUTAGE_AT + int'($urandom % OUTAGE_AT_SPREAD);
    outage_cycles = OUTAGE_MIN + int'($urandom % OUTAGE_SPREAD);
  end

  // TRAIN goes in at once, before the sideband is up. A retrain starts from a link that was
  // trained once the sideband was up.
  if (retrain) begin
    stale_start(written, written_time);
  end else begin
    reset_both();
    write_reg(0, CD_LINK_CFG, WIDTH_X16 | SPARE_EN | AUTO_TRAIN | fec_config(0));
    write_reg(1, CD_LINK_CFG, WIDTH_X16 | SPARE_EN | AUTO_TRAIN | fec_config(1));
    write_reg(0, CD_LINK_CTRL, TRAIN);
    written = longint'(lclk_cycle);
    written_time = $realtime;
  end

  // Retrain from ACTIVE
  if (retrain) begin
    sbout_wait_both(written + TRAIN_CYCLES, both_cycle, status[0], status[1]);
    if (both_cycle < 0) begin
      sbout_fail("CD_LINK_STS of both dies after TRAIN on A", $sformatf(
                 "ACTIVE within %0d cycles", TRAIN_CYCLES), $sformatf(
                 "A %h, B %h", status[0], status[1]));
      return;
    end
    start_mixed_traffic(8, 1, 1);
    drain(DRAIN_CYCLES, ok);
    if (!ok) return;
    for (int d = 0; d < 2; d++) begin
      write_reg(d, CD_ERR_STS, 32'hFF);
      read_reg(d, CD_RETRAINS, retrains[d]);
    end
    wait_lclk(200 + $urandom % 400);
    write_reg(retrain_b, CD_LINK_CTRL, RETRAIN);
    retrain_cycle = longint'(lclk_cycle);
    tb_note($sformatf("RETRAIN written on die %s", die_name(retrain_b)));
  end

  // Every frame of one die lost
  wait_lclk(outage_at);
  if (lost_b) sb_ba.drop = 1;
  else sb_ab.drop = 1;
  outage_start = longint'(lclk_cycle);
  tb_note($sformatf("frames from die %s lost for %0d cycles", die_name(lost_b), outage_cycles));
  wait_lclk(outage_cycles);
  sb_ab.drop = 0;
  sb_ba.drop = 0;
  outage_end = longint'(lclk_cycle);

  sbout_wait_both(outage_end + OUTAGE_ACTIVE_LIMIT, both_cycle, status[0], status[1]);
  $display("RESULT train_sb_outage seed=%0d retrain=%0d retrain_on=%s lost_from=%s outage_at=%0d outage_cycles=%0d frames_lost=%0d outage_end=%0d both_active=%0d after_outage=%0d",
           seed, retrain, retrain ? die_name(retrain_b) : "-", die_name(lost_b), outage_at,
           outage_cycles, lost_b ? sb_ba.frames_lost : sb_ab.frames_lost, outage_end, both_cycle,
           both_cycle < 0 ? -1 : both_cycle - outage_end);
  if (both_cycle < 0) begin
    sbout_fail("CD_LINK_STS of both dies after the sideband came back", $sformatf(
               "ACTIVE within %0d cycles (cycle %0d)", OUTAGE_ACTIVE_LIMIT,
               outage_end + OUTAGE_ACTIVE_LIMIT), $sformatf(
               "A %h (LSTATE %0d), B %h (LSTATE %0d) at cycle %0d", status[0], status[0][3:1],
               status[1], status[1][3:1], lclk_cycle));
    sbout_print_frames(written_time);
    return;
  end

  // A retrain keeps the link layer and is no link loss
  if (retrain) begin
    for (int d = 0; d < 2; d++) begin
      logic [31:0] retrains_now;
      read_reg(d, CD_ERR_STS, errors[d]);
      read_reg(d, CD_RETRAINS, retrains_now);
      if (errors[d][CD_ERR_LINK_DOWN_BIT] !== 1'b0)
        sbout_fail($sformatf("die %s CD_ERR_STS.LINK_DOWN after the retrain", die_name(d)), "0",
                   $sformatf("CD_ERR_STS %h", errors[d]));
      if (retrains_now == retrains[d])
        sbout_fail($sformatf("die %s CD_RETRAINS after RETRAIN on die %s", die_name(d),
                             die_name(retrain_b)), $sformatf("more than %0d", retrains[d]),
                   $sformatf("%0d", retrains_now));
    end
  end

  sbout_traffic("after the sideband outage");
  stale_check_format();
  if (error_count != 0) sbout_print_frames(written_time);
endtask

// SLEEP at die I, TRAIN written in SLEEP on die X, link reset of the other die, then the wake
task automatic test_sleep_train_linkdown();
  bit initiator_b = sbout_pick("INITIATOR");
  bit train_b = sbout_pick("TRAIN_ON");
  bit reset_b = !train_b;
  int train_at = SLEEP_TRAIN_AT + int'($urandom % SLEEP_TRAIN_AT_SPREAD);
  int reset_at = SLEEP_RESET_AT + int'($urandom % SLEEP_RESET_AT_SPREAD);
  int reset_cycles = SLEEP_RESET_MIN + int'($urandom % SLEEP_RESET_SPREAD);
  realtime sleep_time;
  longint train_cycle;
  longint reset_cycle;
  longint qactive_cycle;
  longint wake_cycle;
  longint both_cycle;
  longint start;
  logic [31:0] status[2];
  logic [31:0] value;
  bit accepted;
  bit ok;
  watchdog_cycles = 300000;

  reset_both();
  bring_up_both_auto(ok);
  if (!ok) return;
  start_mixed_traffic(8, 1, 1);
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  wait_lclk(200 + $urandom % 400);

  // SLEEP accepted, both dies in it
  sleep_time = $realtime;
  qchan(initiator_b, SLEEP, accepted);
  if (!accepted) begin
    sbout_fail($sformatf("SLEEP request at die %s on a quiet link", die_name(initiator_b)),
               "accepted", "denied");
    qchan_withdraw(initiator_b);
    return;
  end
  for (int d = 0; d < 2; d++) begin
    start = longint'(lclk_cycle);
    do read_reg(d, CD_LINK_STS, value);
    while ((value[9:8] !== CD_PST_SLEEP || value[0]) && longint'(lclk_cycle) - start < 5000);
    if (value[9:8] !== CD_PST_SLEEP || value[0]) begin
      sbout_fail($sformatf("die %s CD_LINK_STS after SLEEP was accepted", die_name(d)), "SLEEP",
                 $sformatf("%h", value));
      return;
    end
  end

  wait_lclk(train_at);
  write_reg(train_b, CD_LINK_CTRL, TRAIN);
  train_cycle = longint'(lclk_cycle);
  tb_note($sformatf("TRAIN written on die %s in SLEEP", die_name(train_b)));

  // Link reset of the other die, which sends LINK_DOWN
  wait_lclk(reset_at);
  set_loss(1);
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  if (reset_b) lane_ba.mon.allow_cut = 1;
  else lane_ab.mon.allow_cut = 1;
  #0.7;
  assert_reset(reset_b, 0);
  reset_cycle = longint'(lclk_cycle);
  wait_lclk(reset_cycles);
  if (reset_b) @(posedge aclk_b);
  else @(posedge aclk_a);
  #0.3;
  release_reset(reset_b, 0);
  tb_note($sformatf("die %s link reset held %0d cycles", die_name(reset_b), reset_cycles));

  // The initiator raises QACTIVE, then the SoC raises QREQn
  qactive_cycle = -1;
  start = longint'(lclk_cycle);
  while (longint'(lclk_cycle) - start < SLEEP_QACTIVE_WAIT) begin
    if ((initiator_b ? die_b.qactive : die_a.qactive) === 1'b1) begin
      qactive_cycle = longint'(lclk_cycle);
      break;
    end
    wait_lclk(1);
  end
  wake_cycle = longint'(lclk_cycle);
  qchan_withdraw(initiator_b);

  sbout_wait_both(wake_cycle + TRAIN_CYCLES, both_cycle, status[0], status[1]);
  $display("RESULT sleep_train_linkdown seed=%0d initiator=%s train_on=%s reset_on=%s train_after_sleep=%0d reset_after_train=%0d reset_cycles=%0d qactive_after_reset=%0d wake=%0d active_after_wake=%0d",
           seed, die_name(initiator_b), die_name(train_b), die_name(reset_b), train_at, reset_at,
           reset_cycles, qactive_cycle < 0 ? -1 : qactive_cycle - reset_cycle, wake_cycle,
           both_cycle < 0 ? -1 : both_cycle - wake_cycle);
  if (both_cycle < 0) begin
    sbout_fail("CD_LINK_STS of both dies after the wake", $sformatf(
               "ACTIVE within %0d cycles (cycle %0d)", TRAIN_CYCLES, wake_cycle + TRAIN_CYCLES),
               $sformatf("A %h (LSTATE %0d), B %h (LSTATE %0d)", status[0], status[0][3:1],
                         status[1], status[1][3:1]));
    sbout_print_frames(sleep_time);
    return;
  end

  // The loss window closes once the partner's transactions are answered
  die_a.axi.wait_idle(20000, ok);
  die_b.axi.wait_idle(20000, ok);
  drain(DRAIN_CYCLES, ok);
  wait_lclk(3000);
  lane_ab.mon.allow_cut = 0;
  lane_ba.mon.allow_cut = 0;
  set_loss(0);
  sbout_traffic("after the wake");
endtask

task automatic run_sbout_test(input string name, output bit found);
  found = 1;
  case (name)
    "train_sb_outage": fork test_train_sb_outage(); join
    "sleep_train_linkdown": fork test_sleep_train_linkdown(); join
    default: found = 0;
  endcase
endtask
