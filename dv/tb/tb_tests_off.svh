// Training and remote register access against a die held in OFF, included in tb_top

// The pair stays in OFF 5,000 to 60,000 cycles, and the partner acts 500 to 2,000 cycles in
localparam int OFF_HOLD_MIN = 5000;
localparam int OFF_HOLD_SPREAD = 55001;
localparam int OFF_ACT_MIN = 500;
localparam int OFF_ACT_SPREAD = 1501;

// Bound from QREQn rising to both dies ACTIVE. A training the partner began in OFF can time out
// (32,767 cycles) just as the wake training gets going, and a whole training (20,000) follows.
// On top come one sideband retry (1,536 aclk cycles, 7,373 lclk cycles) for a TRAIN_REQ that
// waited unacknowledged, and the WAKE frame with the PHY's 300 cycles out of P3.
localparam int OFF_TRAIN_TIMEOUT = 32767;
localparam int OFF_SB_RETRY = 7373;
localparam int OFF_WAKE_FRAME = 2000;
localparam int OFF_ACTIVE_LIMIT = OFF_TRAIN_TIMEOUT + TRAIN_CYCLES + OFF_SB_RETRY + OFF_WAKE_FRAME;
localparam int OFF_REMOTE_LIMIT = 40000;
localparam int OFF_QACTIVE_LIMIT = 20000;

localparam int OFF_CASE_RESET = 0;
localparam int OFF_CASE_TRAIN = 1;
localparam int OFF_CASE_REMOTE = 2;

bit off_watching;
bit off_partner_held;
int off_watchers;
bit off_qactive_seen;
longint off_fault_cycle;

function automatic string off_case_name(int variant);
  case (variant)
    OFF_CASE_RESET: return "partner_reset_train";
    OFF_CASE_TRAIN: return "partner_train";
    default: return "remote_read";
  endcase
endfunction

function automatic void off_fail(string what, string expected, string seen);
  tb_error($sformatf("off_partner_train seed %0d: %s: expected %s, seen %s", seed, what, expected,
                     seen));
endfunction

function automatic logic [35:0] off_lane_requests(bit on_b);
  return on_b ? b_pwr_req : a_pwr_req;
endfunction

function automatic logic off_power_enable(bit on_b);
  return on_b ? die_b.link_pwr_en : die_a.link_pwr_en;
endfunction

// A die held in OFF keeps its power switch open, every lane at P3 and its transmit lanes quiet,
// and the initiator keeps QACCEPTn low until QREQn rises
task automatic off_watch(input bit on_b, input bit initiator);
  bit reported = 0;
  while (off_watching) begin
    @(posedge lclk);
    if (initiator && (on_b ? die_b.qactive : die_a.qactive) === 1'b1) off_qactive_seen = 1;
    if (!initiator && !off_partner_held) continue;
    if (reported) continue;
    if (off_power_enable(on_b) !== 1'b0) begin
      off_fail($sformatf("die %s link_pwr_en while the pair is in OFF", die_name(on_b)), "0", "1");
      reported = 1;
    end else if (off_lane_requests(on_b) !== {18{2'd3}}) begin
      off_fail($sformatf("die %s lane power requests while the pair is in OFF", die_name(on_b)),
               "P3 on every lane", $sformatf("%h", off_lane_requests(on_b)));
      reported = 1;
    end else if ((on_b ? b_tx_data : a_tx_data) !== '0) begin
      off_fail($sformatf("die %s transmit lanes while the pair is in OFF", die_name(on_b)),
               "zero", "a word sent");
      reported = 1;
    end else if (initiator && (on_b ? die_b.qacceptn : die_a.qacceptn) !== 1'b0) begin
      off_fail($sformatf("die %s QACCEPTn while QREQn is low", die_name(on_b)), "0", "1");
      reported = 1;
    end
    if (reported) off_fault_cycle = longint'(lclk_cycle);
  end
  off_watchers--;
endtask

// Software's view of one die in OFF: never ACTIVE, and PSTATE OFF while it is held there
task automatic off_check_status(input bit on_b, input bit held, input string when);
  logic [31:0] value;
  read_reg(on_b, CD_LINK_STS, value);
  if (value[CD_STS_ACTIVE_BIT] !== 1'b0)
    off_fail($sformatf("die %s CD_LINK_STS %s", die_name(on_b), when), "ACTIVE clear",
             $sformatf("%h", value));
  else if (held && value[9:8] !== CD_PST_OFF)
    off_fail($sformatf("die %s CD_LINK_STS %s", die_name(on_b), when), "PSTATE OFF (3)",
             $sformatf("%h (PSTATE %0d)", value, value[9:8]));
endtask

// Poll one die until ACTIVE; cycles from `start`, or -1
task automatic off_wait_active(input bit on_b, input longint start, output longint cycles);
  logic [31:0] value;
  cycles = -1;
  while (longint'(lclk_cycle) < start + longint'(OFF_ACTIVE_LIMIT) + 5000) begin
    read_reg(on_b, CD_LINK_STS, value);
    if (value[CD_STS_ACTIVE_BIT] === 1'b1) begin
      cycles = longint'(lclk_cycle) - start;
      break;
    end
  end
endtask

task automatic off_poll_remote(input bit on_b, input int limit, output logic [31:0] control,
                               output longint cycles);
  longint start = longint'(lclk_cycle);
  do read_reg(on_b, CD_RMT_CTRL, control);
  while (control[31] && longint'(lclk_cycle) - start < longint'(limit));
  cycles = longint'(lclk_cycle) - start;
endtask

// Frames of one die's sideband begun in a span: ACKs of training frames, and TRAIN_REQs
function automatic int off_training_acks(bit from_b, realtime from_time, realtime to_time);
  int count = 0;
  if (from_b) begin
    foreach (sb_ba.frames[i])
      if (sb_ba.frames[i].opcode == SB_ACK && sb_ba.frames[i].start_time >= from_time &&
          sb_ba.frames[i].start_time < to_time &&
          (sb_ba.frames[i].payload[5:0] == SB_TRAIN_REQ || sb_ba.frames[i].payload[5:0] == 6'h05))
        count++;
  end else begin
    foreach (sb_ab.frames[i])
      if (sb_ab.frames[i].opcode == SB_ACK && sb_ab.frames[i].start_time >= from_time &&
          sb_ab.frames[i].start_time < to_time &&
          (sb_ab.frames[i].payload[5:0] == SB_TRAIN_REQ || sb_ab.frames[i].payload[5:0] == 6'h05))
        count++;
  end
  return count;
endfunction

function automatic int off_train_requests(bit from_b, realtime from_time, realtime to_time);
  return from_b ? sb_ba.count_frames(SB_TRAIN_REQ, '0, from_time, to_time)
                : sb_ab.count_frames(SB_TRAIN_REQ, '0, from_time, to_time);
endfunction

// Die I goes to OFF, and while the pair is there its partner P is reset and trains, trains, or
// reads a register of I over the sideband. +OFF_CASE=a|b|c picks the case, otherwise seed mod 3.
// The initiator is A for seeds 0 to 2 mod 6 and B for the rest.
task automatic test_off_partner_train();
  string case_arg;
  int variant = seed % 3;
  bit initiator_b = 1'((seed / 3) % 2);
  bit partner_b = !initiator_b;
  bit wake_from_partner;
  int hold = OFF_HOLD_MIN + int'($urandom % OFF_HOLD_SPREAD);
  int act_at = OFF_ACT_MIN + int'($urandom % OFF_ACT_SPREAD);
  int pick = int'($urandom % 5);
  logic [11:0] address;
  logic [31:0] expected;
  logic [31:0] care = 32'hFFFF_FFFF;
  logic [31:0] window = 32'h100 + $urandom % 32'hFE00;
  logic [31:0] value;
  logic [31:0] control;
  longint remote_cycles = -1;
  longint off_cycle;
  realtime off_time;
  realtime act_time;
  realtime reset_time = 0.0;
  longint raised;
  realtime raised_time;
  longint active_cycles[2];
  int qactive_after = -1;
  int acks;
  int requests;
  int first;
  string wake_cause;
  string remote_name;
  bit accepted;
  bit ok;
  watchdog_cycles = 450000;

  if ($value$plusargs("OFF_CASE=%s", case_arg))
    variant = case_arg == "a" ? OFF_CASE_RESET : case_arg == "b" ? OFF_CASE_TRAIN : OFF_CASE_REMOTE;
  wake_from_partner = variant != OFF_CASE_RESET && $urandom % 2 == 1;
  tb_note($sformatf("%s: OFF from die %s, %0d cycles held, partner acts after %0d%s",
                    off_case_name(variant), die_name(initiator_b), hold, act_at,
                    wake_from_partner ? ", a read at the partner wakes the pair" : ""));

  // Link up at x16 with SPARE_EN and AUTO_TRAIN on both dies
  reset_both();
  write_reg(0, CD_LINK_CFG, WIDTH_X16 | SPARE_EN | AUTO_TRAIN | fec_config(0));
  write_reg(1, CD_LINK_CFG, WIDTH_X16 | SPARE_EN | AUTO_TRAIN | fec_config(1));
  write_reg(0, CD_LINK_CTRL, TRAIN);
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  if (ok) die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  if (!ok) return;
  start_mixed_traffic(16, 2, 2);
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;

  // Register of I that P reads in OFF, with its value from the register map
  write_reg(initiator_b, CD_WPOL_CFG, window);
  build_reg_map();
  case (pick)
    0: begin
      address  = CD_ID;
      expected = reg_reset_value(CD_ID);
    end
    1: begin
      address  = CD_WPOL_CFG;
      expected = window & 32'h0000_FFFF;
    end
    2: begin
      address  = CD_PWR_CFG;
      expected = (reg_reset_value(CD_PWR_CFG) & ~32'h3) | 32'(OFF);
    end
    3: begin
      address  = CD_LINK_CFG;
      expected = (WIDTH_X16 | SPARE_EN | AUTO_TRAIN | fec_config(initiator_b)) & 32'h0000_0F7F;
    end
    default: begin
      // Only ACTIVE, PSTATE and SB_UP are known in OFF
      address = CD_LINK_STS;
      expected = (32'(CD_PST_OFF) << 8) | (32'h1 << CD_STS_SB_UP_BIT);
      care = 32'h300 | (32'h1 << CD_STS_SB_UP_BIT) | (32'h1 << CD_STS_ACTIVE_BIT);
    end
  endcase

  // Both dies in OFF
  wait_lclk(200 + $urandom % 400);
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  qchan(initiator_b, OFF, accepted);
  if (!accepted) begin
    off_fail($sformatf("OFF request at die %s on a quiet link", die_name(initiator_b)), "accepted",
             "denied");
    qchan_withdraw(initiator_b);
    return;
  end
  for (int d = 0; d < 2; d++) begin
    longint unsigned start = lclk_cycle;
    do read_reg(1'(d), CD_LINK_STS, value);
    while ((value[9:8] !== CD_PST_OFF || value[0]) && lclk_cycle - start < 5000);
    if (value[9:8] !== CD_PST_OFF || value[0])
      off_fail($sformatf("die %s CD_LINK_STS after the accept", die_name(1'(d))), "OFF, not ACTIVE",
               $sformatf("%h", value));
  end
  check_low_power(OFF, "off_partner_train entry");
  off_cycle = longint'(lclk_cycle);
  off_time = $realtime;

  off_watching = 1;
  off_partner_held = 1;
  off_qactive_seen = 0;
  off_fault_cycle = -1;
  off_watchers = 2;
  fork
    off_watch(initiator_b, 1);
    off_watch(partner_b, 0);
  join_none

  // The partner acts while the pair is in OFF
  wait_lclk(act_at);
  act_time = $realtime;
  case (variant)
    OFF_CASE_RESET: begin
      off_partner_held = 0;
      #0.3;
      assert_reset(partner_b, 1);
      if (partner_b) repeat (16 + $urandom % 16) @(posedge aclk_b);
      else repeat (16 + $urandom % 16) @(posedge aclk_a);
      #0.3;
      release_reset(partner_b, 1);
      reset_time = $realtime;
      if (partner_b) die_b.apb.apb_poll(CD_LINK_STS, 32'h1 << CD_STS_SB_UP_BIT, TRAIN_CYCLES, ok);
      else die_a.apb.apb_poll(CD_LINK_STS, 32'h1 << CD_STS_SB_UP_BIT, TRAIN_CYCLES, ok);
      read_reg(partner_b, CD_LINK_CFG, value);
      if (value !== reg_reset_value(CD_LINK_CFG))
        off_fail($sformatf("die %s CD_LINK_CFG after its auxiliary reset", die_name(partner_b)),
                 $sformatf("%h", reg_reset_value(CD_LINK_CFG)), $sformatf("%h", value));
      write_reg(partner_b, CD_LINK_CTRL, TRAIN);
    end
    OFF_CASE_TRAIN: write_reg(partner_b, CD_LINK_CTRL, TRAIN);
    default: begin
      write_reg(partner_b, CD_RMT_CTRL, RMT_GO | 32'(address));
      off_poll_remote(partner_b, OFF_REMOTE_LIMIT, control, remote_cycles);
    end
  endcase

  // Hold the OFF, reading CD_LINK_STS as software would
  while (longint'(lclk_cycle) < off_cycle + longint'(hold)) begin
    off_check_status(initiator_b, 1, "while the pair is in OFF");
    off_check_status(partner_b, variant != OFF_CASE_RESET, "while the pair is in OFF");
    wait_lclk(2000);
  end

  // A read held at the partner's closed port asks for the wake
  if (wake_from_partner) begin
    logic [47:0] base = REGION_BASIC + (partner_b ? 48'h10_0000 : 48'h0) + 48'h4_0000;
    if (partner_b) die_b.axi.axi_read(8'd9, base, 1, 6, BURST_INCR);
    else die_a.axi.axi_read(8'd9, base, 1, 6, BURST_INCR);
    qactive_after = 0;
    while ((initiator_b ? die_b.qactive : die_a.qactive) !== 1'b1 &&
           qactive_after < OFF_QACTIVE_LIMIT) begin
      wait_lclk(1);
      qactive_after++;
    end
    if ((initiator_b ? die_b.qactive : die_a.qactive) !== 1'b1)
      off_fail($sformatf("die %s QACTIVE after a read held at die %s in OFF", die_name(initiator_b),
                         die_name(partner_b)), $sformatf("high within %0d cycles", OFF_QACTIVE_LIMIT),
               "low");
  end

  // The SoC raises QREQn at I
  off_watching = 0;
  wait (off_watchers == 0);
  raised = longint'(lclk_cycle);
  raised_time = $realtime;
  qchan_withdraw(initiator_b);

  // P's sideband opens with RESET after its auxiliary reset
  if (variant == OFF_CASE_RESET) begin
    first = partner_b ? sb_ba.first_from(reset_time, 1) : sb_ab.first_from(reset_time, 1);
    if (first < 0 || (partner_b ? sb_ba.frames[first].opcode : sb_ab.frames[first].opcode) != 6'h01)
      off_fail($sformatf("first frame other than ACK from die %s after its auxiliary reset",
                         die_name(partner_b)), "RESET", first < 0 ? "none" :
               partner_b ? sb_ba.describe(first) : sb_ab.describe(first));
  end

  // No training frame of P is acknowledged while OFF holds I's link domain
  acks = off_training_acks(initiator_b, off_time, raised_time);
  requests = off_train_requests(partner_b, act_time, raised_time);
  if (acks != 0)
    off_fail($sformatf("ACKs of training frames from die %s while it was held in OFF",
                       die_name(initiator_b)), "none", $sformatf("%0d", acks));

  fork
    off_wait_active(0, raised, active_cycles[0]);
    off_wait_active(1, raised, active_cycles[1]);
  join
  for (int d = 0; d < 2; d++)
    if (active_cycles[d] < 0 || active_cycles[d] > longint'(OFF_ACTIVE_LIMIT))
      off_fail($sformatf("die %s CD_LINK_STS after QREQn rose at die %s", die_name(1'(d)),
                         die_name(initiator_b)), $sformatf("ACTIVE within %0d cycles", OFF_ACTIVE_LIMIT),
               active_cycles[d] < 0 ? "never ACTIVE" : $sformatf("ACTIVE after %0d cycles",
                                                               active_cycles[d]));

  // The remote read ends in OFF with the register's value
  if (variant == OFF_CASE_REMOTE) begin
    if (control[31]) begin
      off_fail($sformatf("remote read of die %s 0x%03h in OFF", die_name(initiator_b), address),
               $sformatf("done within %0d cycles", OFF_REMOTE_LIMIT), "still BUSY");
      off_poll_remote(partner_b, OFF_REMOTE_LIMIT, control, remote_cycles);
      remote_cycles = -1;
    end
    read_reg(partner_b, CD_RMT_RDATA, value);
    if (control[31] || control[RMT_ERR_BIT] || control[11:0] !== address || control[16])
      off_fail($sformatf("die %s CD_RMT_CTRL after the remote read of 0x%03h", die_name(partner_b),
                         address), $sformatf("%h", 32'(address)), $sformatf("%h", control));
    else if ((value & care) !== (expected & care))
      off_fail($sformatf("die %s CD_RMT_RDATA of die %s 0x%03h read in OFF", die_name(partner_b),
                         die_name(initiator_b), address), $sformatf("%h under mask %h", expected, care),
               $sformatf("%h", value));
  end

  wake_cause = wake_from_partner ? "partner_read" : "qreqn";
  remote_name = variant == OFF_CASE_REMOTE ? $sformatf("0x%03h", address) : "-";
  $display("RESULT off_partner_train seed=%0d case=%s initiator=%s hold=%0d act_at=%0d wake=%s qactive_after=%0d qactive_in_off=%0d train_req_from_partner=%0d training_acks_in_off=%0d remote=%s remote_cycles=%0d active_a=%0d active_b=%0d limit=%0d",
           seed, off_case_name(variant), die_name(initiator_b), hold, act_at, wake_cause,
           qactive_after, off_qactive_seen, requests, acks, remote_name, remote_cycles,
           active_cycles[0], active_cycles[1], OFF_ACTIVE_LIMIT);

  // Training frames of both directions for a wake slower than a plain training
  if (active_cycles[0] < 0 || active_cycles[1] < 0 || active_cycles[0] > longint'(TRAIN_CYCLES) ||
      active_cycles[1] > longint'(TRAIN_CYCLES)) begin
    sb_ab.print_training(act_time);
    sb_ba.print_training(act_time);
  end
  if (active_cycles[0] < 0 || active_cycles[1] < 0) return;

  // Fresh training on the lanes and the status software sees
  for (int d = 0; d < 2; d++) begin
    read_reg(1'(d), CD_LINK_STS, value);
    check_link_status(die_name(1'(d)), value, 0, 0);
  end
  if (lane_ab.mon.reinit_pending || lane_ba.mon.reinit_pending)
    off_fail("lanes after the wake", "a fresh training both ways", $sformatf(
             "A->B %0d B->A %0d still pending", lane_ab.mon.reinit_pending,
             lane_ba.mon.reinit_pending));
  lane_ab.mon.reinit_pending = 0;
  lane_ba.mon.reinit_pending = 0;

  // Traffic both ways, none of it lost and none answered with an error
  start_mixed_traffic(16, 2, 2);
  drain(DRAIN_CYCLES, ok);
  expect_no_slverr("off_partner_train");
endtask
