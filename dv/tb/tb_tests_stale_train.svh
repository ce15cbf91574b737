// Training frames held by the sideband across a link reset of die B and across a spell of lost frames

// B's link reset falls 1,000 to 1,600 cycles after B took A's TRAIN_REQ and lasts 20 to 2,000
localparam int STALE_RESET_AFTER = 1000;
localparam int STALE_RESET_SPREAD = 601;
localparam int STALE_HOLD_MIN = 20;
localparam int STALE_HOLD_SPREAD = 1981;
localparam int STALE_TRAIN_DELAY = 8000;

// Frames of one die are lost from 2,000 to 12,000 cycles after TRAIN, for 5,000 to 40,000 cycles
localparam int STALE_DROP_AT = 2000;
localparam int STALE_DROP_AT_SPREAD = 10001;
localparam int STALE_DROP_MIN = 5000;
localparam int STALE_DROP_SPREAD = 35001;

// Polls run this long so that a slow training still reports its figure
localparam int STALE_ACTIVE_LIMIT = 60000;
// Both dies must be ACTIVE within this many cycles of the end of the loss, which leaves room for
// one training time-out (32,767 cycles) and a whole training after it
localparam int STALE_LOSS_LIMIT = 60000;
localparam int STALE_WATCH = 20000;

// The sideband learns of a link reset a few aclk cycles after it falls, so a frame it starts in
// that time is not held against it
localparam realtime STALE_SEEN_NS = 50.0;
// A received frame has reached cd_trn this long after its last bit
localparam realtime STALE_TAKE_NS = 1000.0;

longint stale_active_cycle[2];
bit stale_active_now[2];
longint stale_left_cycle[2];
logic [31:0] stale_left_value[2];
longint stale_both_cycle;
realtime stale_both_time;
int unsigned stale_trainings_at_both[2];
bit stale_watching;
int stale_watchers;

function automatic void stale_fail(string what, string expected, string seen);
  tb_error($sformatf("%s seed %0d: %s: expected %s, seen %s", test_name, seed, what, expected,
                     seen));
endfunction

// Both dies x16 with SPARE_EN and AUTO_TRAIN, sideband up, then TRAIN on A
task automatic stale_start(output longint written, output realtime written_time);
  bit up_a;
  bit up_b;
  reset_both();
  die_a.apb.apb_write(CD_LINK_CFG, WIDTH_X16 | SPARE_EN | AUTO_TRAIN | fec_config(0));
  die_b.apb.apb_write(CD_LINK_CFG, WIDTH_X16 | SPARE_EN | AUTO_TRAIN | fec_config(1));
  die_a.apb.apb_poll(CD_LINK_STS, 32'h1 << CD_STS_SB_UP_BIT, TRAIN_CYCLES, up_a);
  die_b.apb.apb_poll(CD_LINK_STS, 32'h1 << CD_STS_SB_UP_BIT, TRAIN_CYCLES, up_b);
  die_a.apb.apb_write(CD_LINK_CTRL, TRAIN);
  written = longint'(lclk_cycle);
  written_time = $realtime;
endtask

// Poll one die until ACTIVE; cycles from `start`, or -1
task automatic stale_wait_active(input bit on_b, input longint start, output longint cycles);
  logic [31:0] value;
  cycles = -1;
  while (longint'(lclk_cycle) < start + STALE_ACTIVE_LIMIT) begin
    read_reg(on_b, CD_LINK_STS, value);
    if (value[CD_STS_ACTIVE_BIT] === 1'b1) begin
      cycles = longint'(lclk_cycle) - start;
      break;
    end
  end
endtask

// CD_LINK_STS of one die read over and over, noting its first ACTIVE, the moment both dies read
// ACTIVE and the first read after that which finds it out of ACTIVE
task automatic stale_watch(input bit on_b);
  logic [31:0] value;
  while (stale_watching) begin
    read_reg(on_b, CD_LINK_STS, value);
    stale_active_now[on_b] = value[CD_STS_ACTIVE_BIT] === 1'b1 && value[3:1] === CD_LST_ACTIVE;
    if (stale_active_now[on_b] && stale_active_cycle[on_b] < 0)
      stale_active_cycle[on_b] = longint'(lclk_cycle);
    if (stale_both_cycle < 0) begin
      if (stale_active_now[0] && stale_active_now[1]) begin
        stale_both_cycle = longint'(lclk_cycle);
        stale_both_time = $realtime;
        stale_trainings_at_both[0] = lane_ab.mon.trainings;
        stale_trainings_at_both[1] = lane_ba.mon.trainings;
      end
    end else if (!stale_active_now[on_b] && stale_left_cycle[on_b] < 0) begin
      stale_left_cycle[on_b] = longint'(lclk_cycle);
      stale_left_value[on_b] = value;
    end
    // Leave the APB free for more than an aclk cycle, or a waiting access would never get it
    wait_lclk(12);
  end
  stale_watchers--;
endtask

task automatic stale_watch_start();
  for (int d = 0; d < 2; d++) begin
    stale_active_cycle[d] = -1;
    stale_active_now[d] = 0;
    stale_left_cycle[d] = -1;
  end
  stale_both_cycle = -1;
  stale_watching = 1;
  stale_watchers = 2;
  fork
    stale_watch(0);
    stale_watch(1);
  join_none
endtask

task automatic stale_watch_stop();
  stale_watching = 0;
  wait (stale_watchers == 0);
endtask

// Every frame either die sent keeps the frame format
function automatic void stale_check_format();
  if (sb_ab.bad_frames + sb_ab.cut_frames != 0)
    stale_fail("frames die A sent", "all 64 bits with bit 56 zero and a good CRC-8",
               $sformatf("%0d malformed, %0d cut", sb_ab.bad_frames, sb_ab.cut_frames));
  if (sb_ba.bad_frames + sb_ba.cut_frames != 0)
    stale_fail("frames die B sent", "all 64 bits with bit 56 zero and a good CRC-8",
               $sformatf("%0d malformed, %0d cut", sb_ba.bad_frames, sb_ba.cut_frames));
endfunction

// B's link domain reset while its TRAIN_REQ waits on the sideband, then TRAIN on B
task automatic test_stale_train_reset();
  longint written;
  realtime written_time;
  longint taken;
  longint reset_cycle;
  realtime reset_time;
  longint released;
  longint train_b;
  realtime train_b_time;
  longint active_cycles[2];
  int delay = STALE_RESET_AFTER + int'($urandom % STALE_RESET_SPREAD);
  int hold = STALE_HOLD_MIN + int'($urandom % STALE_HOLD_SPREAD);
  int request;
  int first;
  int link_down;
  int stale;
  bit request_started;
  bit ok;
  watchdog_cycles = 200000;

  stale_start(written, written_time);

  // B takes A's first TRAIN_REQ once its last bit is in
  request = -1;
  while (request < 0 && longint'(lclk_cycle) < written + TRAIN_CYCLES) begin
    wait_lclk(8);
    request = sb_ab.find(SB_TRAIN_REQ, written_time);
  end
  if (request < 0) begin
    stale_fail("TRAIN_REQ from die A after TRAIN", "one within 20000 cycles", "none");
    return;
  end
  taken = sb_ab.frames[request].end_cycle;
  while (longint'(lclk_cycle) < taken + delay) wait_lclk(1);

  // Link reset of B
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  #0.7;
  assert_reset(1, 0);
  reset_cycle = longint'(lclk_cycle);
  reset_time = $realtime;
  stale = sb_ba.find(SB_TRAIN_REQ, written_time);
  request_started = stale >= 0 || sb_ba.sending(SB_TRAIN_REQ);
  tb_note($sformatf("die B link reset %0d cycles after A's TRAIN_REQ ended, held %0d cycles", delay,
                    hold));
  wait_lclk(hold);
  @(posedge aclk_b);
  #0.3;
  release_reset(1, 0);
  released = longint'(lclk_cycle);

  // Both dies DOWN until TRAIN on B, A from the moment B's LINK_DOWN has reached it
  fork
    stale_expect_down(1, released + STALE_TRAIN_DELAY, reset_time);
    stale_expect_down(0, released + STALE_TRAIN_DELAY, reset_time);
  join

  write_reg(1, CD_LINK_CTRL, TRAIN);
  train_b = longint'(lclk_cycle);
  train_b_time = $realtime;

  fork
    stale_wait_active(0, train_b, active_cycles[0]);
    stale_wait_active(1, train_b, active_cycles[1]);
  join
  for (int d = 0; d < 2; d++)
    if (active_cycles[d] < 0 || active_cycles[d] > TRAIN_CYCLES)
      stale_fail($sformatf("die %s CD_LINK_STS after TRAIN on B", die_name(d)),
                 $sformatf("ACTIVE within %0d cycles", TRAIN_CYCLES),
                 active_cycles[d] < 0 ? $sformatf("not ACTIVE within %0d cycles", STALE_ACTIVE_LIMIT)
                                      : $sformatf("ACTIVE after %0d cycles", active_cycles[d]));

  // LINK_DOWN goes first after the reset, and no training frame of before it follows
  first = sb_ba.first_from(reset_time + STALE_SEEN_NS, 1);
  link_down = sb_ba.find(SB_LINK_DOWN, reset_time);
  if (first < 0 || sb_ba.frames[first].opcode != SB_LINK_DOWN)
    stale_fail("first frame other than ACK that die B sent after its link reset", "LINK_DOWN",
               first < 0 ? "none" : sb_ba.describe(first));
  stale = sb_ba.first_training(reset_time + STALE_SEEN_NS, train_b_time, 0);
  if (stale >= 0)
    stale_fail("training frames from die B between its link reset and TRAIN on B", "none",
               sb_ba.describe(stale));
  stale_check_format();

  $display("RESULT stale_train_reset seed=%0d reset_after=%0d hold=%0d b_request_on_wire=%0d link_down_start=%0d active_a=%0d active_b=%0d training_frames_b=%0d",
           seed, delay, hold, request_started,
           link_down < 0 ? -1 : sb_ba.frames[link_down].start_cycle - reset_cycle,
           active_cycles[0], active_cycles[1],
           sb_ba.count_training(reset_time + STALE_SEEN_NS, train_b_time));
  sb_ab.print_training(written_time);
  sb_ba.print_training(written_time);
  if (active_cycles[0] < 0 || active_cycles[1] < 0) return;

  // Traffic both ways, none of it lost
  start_mixed_traffic(16, 2, 2);
  drain(DRAIN_CYCLES, ok);
endtask

// One die's LSTATE must read DOWN until a cycle; for A only once B's LINK_DOWN has reached it
task automatic stale_expect_down(input bit on_b, input longint deadline, input realtime reset_time);
  logic [31:0] value;
  bit reported = 0;
  while (longint'(lclk_cycle) < deadline) begin
    int link_down = sb_ba.find(SB_LINK_DOWN, reset_time);
    bit required = on_b ||
        (link_down >= 0 && $realtime >= sb_ba.frames[link_down].end_time + STALE_TAKE_NS);
    read_reg(on_b, CD_LINK_STS, value);
    if (required && value[3:1] !== CD_LST_DOWN && !reported) begin
      stale_fail($sformatf("die %s CD_LINK_STS after B's link reset, before TRAIN on B",
                           die_name(on_b)), "LSTATE DOWN (0)",
                 $sformatf("%h (LSTATE %0d)", value, value[3:1]));
      reported = 1;
    end
  end
endtask

// Frames of one die lost for a while during training; no stale frame may touch the ACTIVE link
task automatic test_stale_train_loss();
  longint written;
  realtime written_time;
  bit from_b = 1'($urandom % 2);
  int drop_at = STALE_DROP_AT + int'($urandom % STALE_DROP_AT_SPREAD);
  int drop_cycles = STALE_DROP_MIN + int'($urandom % STALE_DROP_SPREAD);
  longint drop_end;
  logic [31:0] retrains_before[2];
  logic [31:0] retrains_after[2];
  logic [31:0] errors[2];
  realtime watch_end;
  int stale;
  bit ok;
  watchdog_cycles = 300000;

  stale_start(written, written_time);
  stale_watch_start();

  // Every frame of one die lost
  wait_lclk(drop_at);
  if (from_b) sb_ba.drop = 1;
  else sb_ab.drop = 1;
  tb_note($sformatf("frames from die %s lost for %0d cycles", die_name(from_b), drop_cycles));
  wait_lclk(drop_cycles);
  sb_ab.drop = 0;
  sb_ba.drop = 0;
  drop_end = longint'(lclk_cycle);

  while (stale_both_cycle < 0 && longint'(lclk_cycle) < drop_end + STALE_LOSS_LIMIT) wait_lclk(16);
  if (stale_both_cycle < 0) begin
    stale_watch_stop();
    stale_fail("CD_LINK_STS of both dies after the loss", $sformatf(
               "ACTIVE within %0d cycles", STALE_LOSS_LIMIT), $sformatf(
               "A first ACTIVE at %0d, B at %0d, never both", stale_active_cycle[0],
               stale_active_cycle[1]));
    sb_ab.print_training(written_time);
    sb_ba.print_training(written_time);
    return;
  end

  // Link quiet for a while, with traffic both ways
  for (int d = 0; d < 2; d++) begin
    write_reg(d, CD_ERR_STS, 32'h1 << CD_ERR_LINK_DOWN_BIT);
    read_reg(d, CD_RETRAINS, retrains_before[d]);
  end
  start_mixed_traffic(16, 2, 2);
  wait_lclk(STALE_WATCH);
  stale_watch_stop();
  watch_end = $realtime;
  for (int d = 0; d < 2; d++) begin
    read_reg(d, CD_RETRAINS, retrains_after[d]);
    read_reg(d, CD_ERR_STS, errors[d]);
  end

  for (int d = 0; d < 2; d++) begin
    string die = die_name(d);
    if (stale_left_cycle[d] >= 0)
      stale_fail($sformatf("die %s CD_LINK_STS after both dies were ACTIVE", die), "ACTIVE",
                 $sformatf("%h at cycle %0d", stale_left_value[d], stale_left_cycle[d]));
    if (retrains_after[d] != retrains_before[d])
      stale_fail($sformatf("die %s CD_RETRAINS after both dies were ACTIVE", die),
                 $sformatf("%0d", retrains_before[d]), $sformatf("%0d", retrains_after[d]));
    if (errors[d][CD_ERR_LINK_DOWN_BIT] !== 1'b0)
      stale_fail($sformatf("die %s CD_ERR_STS.LINK_DOWN after both dies were ACTIVE", die), "0",
                 $sformatf("CD_ERR_STS %h", errors[d]));
  end
  if (lane_ab.mon.trainings != stale_trainings_at_both[0])
    stale_fail("trainings on the lanes from die A after both dies were ACTIVE",
               $sformatf("%0d", stale_trainings_at_both[0]), $sformatf("%0d", lane_ab.mon.trainings));
  if (lane_ba.mon.trainings != stale_trainings_at_both[1])
    stale_fail("trainings on the lanes from die B after both dies were ACTIVE",
               $sformatf("%0d", stale_trainings_at_both[1]), $sformatf("%0d", lane_ba.mon.trainings));

  // No training frame once both are ACTIVE, least of all one that claims a link-layer reset
  for (int d = 0; d < 2; d++) begin
    int flagged = d ? sb_ba.first_training(stale_both_time, watch_end, 1)
                    : sb_ab.first_training(stale_both_time, watch_end, 1);
    stale = d ? sb_ba.first_training(stale_both_time, watch_end, 0)
              : sb_ab.first_training(stale_both_time, watch_end, 0);
    if (flagged >= 0)
      stale_fail($sformatf("TRAIN_REQ with the link-layer-reset flag from die %s after both dies were ACTIVE",
                           die_name(d)), "none",
                 d ? sb_ba.describe(flagged) : sb_ab.describe(flagged));
    else if (stale >= 0)
      stale_fail($sformatf("training frames from die %s after both dies were ACTIVE", die_name(d)),
                 "none", d ? sb_ba.describe(stale) : sb_ab.describe(stale));
  end
  stale_check_format();

  $display("RESULT stale_train_loss seed=%0d lost_from=%s drop_at=%0d drop_cycles=%0d frames_lost=%0d active_a=%0d active_b=%0d both=%0d after_loss=%0d training_frames_after=%0d/%0d",
           seed, die_name(from_b), drop_at, drop_cycles,
           from_b ? sb_ba.frames_lost : sb_ab.frames_lost, stale_active_cycle[0] - written,
           stale_active_cycle[1] - written, stale_both_cycle - written, stale_both_cycle - drop_end,
           sb_ab.count_training(stale_both_time, watch_end),
           sb_ba.count_training(stale_both_time, watch_end));
  sb_ab.print_training(written_time);
  sb_ba.print_training(written_time);

  drain(DRAIN_CYCLES, ok);
endtask
