// TRAIN on die A that meets a link reset of die B while B's sideband sends another frame

// Placements per seed, one of them the control case
localparam int ACKRACE_PLACEMENTS = 4;
// TRAIN on A 0 to 100 aclk cycles after B's REG_RESP is known by its opcode
localparam int ACKRACE_TRAIN_SPREAD = 101;
localparam int ACKRACE_HOLD_MIN = 20;
localparam int ACKRACE_HOLD_SPREAD = 1981;
// Control case: B's link reset 0 to 600 cycles after its ACK of A's TRAIN_REQ is logged
localparam int ACKRACE_CONTROL_SPREAD = 601;
localparam int ACKRACE_LOSS_LIMIT = 60000;
localparam int ACKRACE_DOWN_WATCH = 8000;
localparam int ACKRACE_FRAME_LIMIT = 20000;
// The sideband sees a link reset up to 5 aclk cycles after lrst_n falls
localparam realtime ACKRACE_SEEN_NS = 50.0;
// A received frame has reached the far link layer this long after its last bit
localparam realtime ACKRACE_TAKE_NS = 1000.0;
localparam logic [5:0] ACKRACE_LANE_RESULT = 6'h05;

int ackrace_failures;

function automatic void ackrace_fail(int placement, string what, string expected, string seen);
  ackrace_failures++;
  tb_error($sformatf("%s seed %0d placement %0d: %s: expected %s, seen %s", test_name, seed,
                     placement, what, expected, seen));
endfunction

function automatic bit ackrace_active(logic [31:0] status);
  return status[CD_STS_ACTIVE_BIT] === 1'b1 && status[3:1] === CD_LST_ACTIVE;
endfunction

// Cycles from `start` until one die reads ACTIVE, or -1 at `start + limit`
task automatic ackrace_wait_active(input bit on_b, input longint start, input int limit,
                                   output longint cycles);
  logic [31:0] value;
  cycles = -1;
  while (longint'(lclk_cycle) < start + limit) begin
    read_reg(on_b, CD_LINK_STS, value);
    if (ackrace_active(value)) begin
      cycles = longint'(lclk_cycle) - start;
      break;
    end
  end
endtask

task automatic ackrace_wait_both(input longint start, input int limit, output longint cycles_a,
                                 output longint cycles_b);
  fork
    ackrace_wait_active(0, start, limit, cycles_a);
    ackrace_wait_active(1, start, limit, cycles_b);
  join
endtask

// First ACK from B of a TRAIN_REQ begun at or after a time, or -1
function automatic int ackrace_train_ack(realtime from_time);
  foreach (sb_ba.frames[i])
    if (sb_ba.frames[i].opcode == SB_ACK && sb_ba.frames[i].payload[5:0] == SB_TRAIN_REQ &&
        sb_ba.frames[i].start_time >= from_time)
      return i;
  return -1;
endfunction

// B's LINK_DOWN after a reset, waited for until its last bit is logged
task automatic ackrace_link_down(input realtime reset_time, output int index);
  longint start = longint'(lclk_cycle);
  index = sb_ba.find(SB_LINK_DOWN, reset_time);
  while (index < 0 && longint'(lclk_cycle) < start + ACKRACE_FRAME_LIMIT) begin
    wait_lclk(8);
    index = sb_ba.find(SB_LINK_DOWN, reset_time);
  end
endtask

// Link reset of B, held for a random time
task automatic ackrace_reset_b(input int hold, output longint reset_cycle,
                               output realtime reset_time);
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  lane_ba.mon.allow_cut = 1;
  #0.7;
  assert_reset(1, 0);
  reset_cycle = longint'(lclk_cycle);
  reset_time = $realtime;
  wait_lclk(hold);
  @(posedge aclk_b);
  #0.3;
  release_reset(1, 0);
endtask

// Without the link the rest of the test means nothing; TRAIN once more to go on
task automatic ackrace_recover(input int placement, output bit alive);
  longint start;
  longint cycles[2];
  write_reg(0, CD_LINK_CTRL, TRAIN);
  start = longint'(lclk_cycle);
  ackrace_wait_both(start, ACKRACE_LOSS_LIMIT, cycles[0], cycles[1]);
  alive = cycles[0] >= 0 && cycles[1] >= 0;
  if (!alive)
    ackrace_fail(placement, "CD_LINK_STS after a further TRAIN on A", "both ACTIVE",
                 $sformatf("A after %0d, B after %0d cycles (-1 never)", cycles[0], cycles[1]));
endtask

task automatic ackrace_traffic(input int placement);
  bit ok;
  lane_ba.mon.allow_cut = 0;
  start_mixed_traffic(8, 1, 1);
  drain(DRAIN_CYCLES, ok);
  if (!ok) ackrace_fail(placement, "traffic after ACTIVE", "all of it delivered", "not drained");
endtask

// A's TRAIN_REQ ends at B after B's link reset, while B still sends its REG_RESP
task automatic ackrace_race(input int placement, output bit alive);
  int train_delay = int'($urandom % ACKRACE_TRAIN_SPREAD);
  int hold = ACKRACE_HOLD_MIN + int'($urandom % ACKRACE_HOLD_SPREAD);
  int reset_delay;
  int room;
  int bits_left = 0;
  bit busy = 0;
  longint start;
  longint written;
  longint reset_cycle;
  realtime response_start;
  realtime write_start;
  realtime reset_time;
  logic [31:0] control;
  logic [31:0] value;
  longint cycles[2];
  int request;
  int link_down;
  int ack;
  int first;
  int flagged;
  real request_after_ns = -1.0;
  alive = 1;

  // A reads B's CD_ID remotely and B's REG_RESP is known six bits in
  write_reg(0, CD_RMT_CTRL, RMT_GO | 32'(CD_ID));
  start = longint'(lclk_cycle);
  while (!sb_ba.sending(SB_REG_RESP) && longint'(lclk_cycle) < start + ACKRACE_FRAME_LIMIT)
    wait_lclk(1);
  if (!sb_ba.sending(SB_REG_RESP)) begin
    ackrace_fail(placement, "frames from B after A's remote read", "REG_RESP", "none");
    alive = 0;
    return;
  end
  response_start = sb_ba.frame_start;
  room = int'((response_start + FRAME_NS - $realtime) / ACLK_NS) - 4;
  reset_delay = room > 0 ? int'($urandom % room) : 0;

  fork
    begin
      repeat (train_delay) @(posedge aclk_a);
      write_start = $realtime;
      write_reg(0, CD_LINK_CTRL, TRAIN);
      written = longint'(lclk_cycle);
    end
    begin
      repeat (reset_delay) @(posedge aclk_b);
      busy = sb_ba.sending(SB_REG_RESP);
      bits_left = 64 - sb_ba.log_bits;
      ackrace_reset_b(hold, reset_cycle, reset_time);
    end
  join
  if (!busy)
    ackrace_fail(placement, "B's sideband transmitter as lrst_n falls", "sending REG_RESP",
                 "idle or another frame");

  // The read that kept B busy is answered
  start = longint'(lclk_cycle);
  do read_reg(0, CD_RMT_CTRL, control);
  while (control[31] && longint'(lclk_cycle) < start + ACKRACE_FRAME_LIMIT);
  read_reg(0, CD_RMT_RDATA, value);
  if (control[31] || control[RMT_ERR_BIT] || value !== CD_ID_VALUE)
    ackrace_fail(placement, "A's remote read of B's CD_ID", $sformatf("done, %h", CD_ID_VALUE),
                 $sformatf("CD_RMT_CTRL %h, RDATA %h", control, value));

  ackrace_link_down(reset_time, link_down);
  if (link_down < 0) begin
    ackrace_fail(placement, "LINK_DOWN from B after its link reset", "one", "none");
    alive = 0;
    return;
  end
  while ($realtime < sb_ba.frames[link_down].end_time + ACKRACE_TAKE_NS) wait_lclk(8);
  ackrace_wait_both(written, ACKRACE_LOSS_LIMIT, cycles[0], cycles[1]);

  // LINK_DOWN first, and no ACK of a TRAIN_REQ that ended after the reset ahead of it
  request = sb_ab.find(SB_TRAIN_REQ, write_start);
  first = sb_ba.first_from(reset_time + ACKRACE_SEEN_NS, 1);
  if (first != link_down)
    ackrace_fail(placement, "first frame other than ACK from B after its link reset",
                 sb_ba.describe(link_down), first < 0 ? "none" : sb_ba.describe(first));
  if (request < 0)
    ackrace_fail(placement, "TRAIN_REQ from A after TRAIN", "one", "none");
  else begin
    request_after_ns = sb_ab.frames[request].end_time - reset_time;
    if (request_after_ns >= ACKRACE_SEEN_NS) begin
      ack = ackrace_train_ack(sb_ab.frames[request].end_time);
      if (ack >= 0 && sb_ba.frames[ack].start_time < sb_ba.frames[link_down].start_time)
        ackrace_fail(placement, $sformatf("B's ACK of A's TRAIN_REQ that ended %0.0f ns after B's link reset",
                                          request_after_ns),
                     $sformatf("no earlier than LINK_DOWN at cycle %0d",
                               sb_ba.frames[link_down].start_cycle), sb_ba.describe(ack));
    end
  end

  // The kept TRAIN restarts with the link-layer-reset flag and needs no other TRAIN
  flagged = sb_ab.first_training(sb_ba.frames[link_down].end_time, $realtime, 1);
  if (flagged < 0)
    ackrace_fail(placement, "TRAIN_REQ from A after B's LINK_DOWN",
                 "one with the link-layer-reset flag", "none");
  for (int d = 0; d < 2; d++)
    if (cycles[d] < 0)
      ackrace_fail(placement, $sformatf("die %s CD_LINK_STS after TRAIN on A", die_name(d)),
                   $sformatf("ACTIVE within %0d cycles", ACKRACE_LOSS_LIMIT), "not ACTIVE");

  $display("RESULT train_ack_race placement=%0d kind=race train_delay_aclk=%0d reset_after_resp_start_ns=%0.0f reset_bits_left=%0d hold=%0d request_end_after_reset_ns=%0.0f link_down_cycle=%0d train_ack_cycle=%0d flagged_request=%0d active_a=%0d active_b=%0d",
           placement, train_delay, reset_time - response_start, bits_left, hold, request_after_ns,
           sb_ba.frames[link_down].start_cycle - reset_cycle,
           request < 0 || ackrace_train_ack(sb_ab.frames[request].end_time) < 0 ? -1 :
           sb_ba.frames[ackrace_train_ack(sb_ab.frames[request].end_time)].start_cycle - reset_cycle,
           flagged >= 0, cycles[0], cycles[1]);
  sb_ab.print_training(write_start);
  sb_ba.print_training(write_start);

  if (cycles[0] < 0 || cycles[1] < 0) ackrace_recover(placement, alive);
  if (alive) ackrace_traffic(placement);
endtask

// Control case: B acknowledged A's TRAIN_REQ before its link reset, so both stay DOWN
task automatic ackrace_control(input int placement, output bit alive);
  int delay = int'($urandom % ACKRACE_CONTROL_SPREAD);
  int hold = ACKRACE_HOLD_MIN + int'($urandom % ACKRACE_HOLD_SPREAD);
  bit train_b = 1'($urandom % 2);
  longint start;
  longint reset_cycle;
  longint released;
  longint written;
  realtime write_start;
  realtime reset_time;
  longint cycles[2];
  int ack;
  int link_down;
  int results;
  alive = 1;

  write_start = $realtime;
  write_reg(0, CD_LINK_CTRL, TRAIN);
  start = longint'(lclk_cycle);
  ack = ackrace_train_ack(write_start);
  while (ack < 0 && longint'(lclk_cycle) < start + ACKRACE_FRAME_LIMIT) begin
    wait_lclk(1);
    ack = ackrace_train_ack(write_start);
  end
  if (ack < 0) begin
    ackrace_fail(placement, "B's ACK of A's TRAIN_REQ", "one", "none");
    alive = 0;
    return;
  end
  wait_lclk(delay);

  // Training must still be short of the lane results
  results = sb_ab.count_frames(ACKRACE_LANE_RESULT, '0, write_start, $realtime) +
            sb_ba.count_frames(ACKRACE_LANE_RESULT, '0, write_start, $realtime) +
            sb_ab.sending(ACKRACE_LANE_RESULT) + sb_ba.sending(ACKRACE_LANE_RESULT);
  if (results != 0)
    ackrace_fail(placement, "LANE_RESULT frames before B's link reset", "none",
                 $sformatf("%0d", results));
  ackrace_reset_b(hold, reset_cycle, reset_time);
  released = longint'(lclk_cycle);

  fork
    ackrace_expect_down(placement, 0, released + ACKRACE_DOWN_WATCH, reset_time);
    ackrace_expect_down(placement, 1, released + ACKRACE_DOWN_WATCH, reset_time);
  join
  link_down = sb_ba.find(SB_LINK_DOWN, reset_time);
  if (link_down < 0) ackrace_fail(placement, "LINK_DOWN from B after its link reset", "one", "none");

  write_reg(train_b, CD_LINK_CTRL, TRAIN);
  written = longint'(lclk_cycle);
  ackrace_wait_both(written, TRAIN_CYCLES, cycles[0], cycles[1]);
  for (int d = 0; d < 2; d++)
    if (cycles[d] < 0)
      ackrace_fail(placement, $sformatf("die %s CD_LINK_STS after TRAIN on %s", die_name(d),
                                        die_name(train_b)),
                   $sformatf("ACTIVE within %0d cycles", TRAIN_CYCLES), "not ACTIVE");

  $display("RESULT train_ack_race placement=%0d kind=control reset_after_ack_cycles=%0d hold=%0d train_on=%s link_down_cycle=%0d active_a=%0d active_b=%0d",
           placement, reset_cycle - sb_ba.frames[ack].end_cycle, hold, die_name(train_b),
           link_down < 0 ? -1 : sb_ba.frames[link_down].start_cycle - reset_cycle, cycles[0],
           cycles[1]);
  sb_ab.print_training(write_start);
  sb_ba.print_training(write_start);

  if (cycles[0] < 0 || cycles[1] < 0) ackrace_recover(placement, alive);
  if (alive) ackrace_traffic(placement);
endtask

// LSTATE DOWN until a cycle, on B throughout and on A once B's LINK_DOWN has reached it
task automatic ackrace_expect_down(input int placement, input bit on_b, input longint deadline,
                                   input realtime reset_time);
  logic [31:0] value;
  bit reported = 0;
  while (longint'(lclk_cycle) < deadline) begin
    int link_down = sb_ba.find(SB_LINK_DOWN, reset_time);
    bit required = on_b ||
        (link_down >= 0 && $realtime >= sb_ba.frames[link_down].end_time + ACKRACE_TAKE_NS);
    read_reg(on_b, CD_LINK_STS, value);
    if (required && value[3:1] !== CD_LST_DOWN && !reported) begin
      ackrace_fail(placement, $sformatf("die %s CD_LINK_STS after B's link reset, before TRAIN",
                                        die_name(on_b)), "LSTATE DOWN (0)",
                   $sformatf("%h (LSTATE %0d)", value, value[3:1]));
      reported = 1;
    end
  end
endtask

task automatic test_train_ack_race();
  int control_at = int'($urandom % ACKRACE_PLACEMENTS);
  bit ok;
  bit alive = 1;
  watchdog_cycles = 100000 + ACKRACE_PLACEMENTS * 150000;
  ackrace_failures = 0;

  reset_both();
  bring_up_both_auto(ok);
  if (!ok) begin
    ackrace_fail(-1, "CD_LINK_STS after TRAIN on A", "both ACTIVE", "not ACTIVE");
    return;
  end
  ackrace_traffic(-1);

  for (int placement = 0; placement < ACKRACE_PLACEMENTS && alive; placement++)
    if (placement == control_at) ackrace_control(placement, alive);
    else ackrace_race(placement, alive);
  stale_check_format();
  $display("RESULT train_ack_race seed=%0d placements=%0d control_at=%0d failures=%0d", seed,
           ACKRACE_PLACEMENTS, control_at, ackrace_failures);
endtask
