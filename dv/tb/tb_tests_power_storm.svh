// Random power, retrain, lane and link-reset events under traffic, included in tb_top

localparam int STORM_SLEEP = 0;
localparam int STORM_OFF = 1;
localparam int STORM_RETRAIN = 2;
localparam int STORM_LINK_RESET = 3;
localparam int STORM_RESUME_BOUND = 20000;
localparam int STORM_SPARES = 2;

// Transmit lanes of A killed so far, physical numbering
int storm_dead[$];

// Error responses seen at both s_axi ports outside link-loss windows
int unsigned storm_outside_errors = 0;
int unsigned storm_errors_mark = 0;

function automatic int unsigned storm_axi_errors();
  return die_a.axi.b_errors + die_a.axi.r_errors + die_b.axi.b_errors + die_b.axi.r_errors;
endfunction

// Open or close a link-loss window, counting the error responses that arrived outside one
task automatic storm_loss(input bit open);
  if (open) storm_outside_errors += storm_axi_errors() - storm_errors_mark;
  else storm_errors_mark = storm_axi_errors();
  set_loss(open);
endtask

function automatic void storm_rates();
  int gaps[4] = '{0, 10, 30, 60};
  die_a.axi.valid_gap_pct = gaps[$urandom % 4];
  die_b.axi.valid_gap_pct = gaps[$urandom % 4];
  die_a.axi.bready_pct = 60 + $urandom % 41;
  die_b.axi.bready_pct = 60 + $urandom % 41;
  die_a.axi.rready_pct = 60 + $urandom % 41;
  die_b.axi.rready_pct = 60 + $urandom % 41;
  die_a.mem.read_latency = 4 + $urandom % 60;
  die_b.mem.read_latency = 4 + $urandom % 60;
  die_a.stream_src.valid_gap_pct = gaps[$urandom % 4];
  die_b.stream_src.valid_gap_pct = gaps[$urandom % 4];
  die_a.flit_src.valid_gap_pct = gaps[$urandom % 4];
  die_b.flit_src.valid_gap_pct = gaps[$urandom % 4];
  die_a.stream_sink.tready_pct = 100 - gaps[$urandom % 3];
  die_b.stream_sink.tready_pct = 100 - gaps[$urandom % 3];
  die_a.flit_sink.ready_pct = 100 - gaps[$urandom % 3];
  die_b.flit_sink.ready_pct = 100 - gaps[$urandom % 3];
  $display("RESULT power_storm gap_pct axi=%0d/%0d stream=%0d/%0d raw=%0d/%0d read_latency=%0d/%0d",
           die_a.axi.valid_gap_pct, die_b.axi.valid_gap_pct, die_a.stream_src.valid_gap_pct,
           die_b.stream_src.valid_gap_pct, die_a.flit_src.valid_gap_pct,
           die_b.flit_src.valid_gap_pct, die_a.mem.read_latency, die_b.mem.read_latency);
endfunction

// Checked work of every kind in both directions
function automatic int unsigned storm_progress(int kind);
  case (kind)
    0: return axi_ab.writes_checked + axi_ab.reads_checked;
    1: return axi_ba.writes_checked + axi_ba.reads_checked;
    2: return stream_ab.beats_checked;
    3: return stream_ba.beats_checked;
    4: return flit_ab.flits_checked;
    default: return flit_ba.flits_checked;
  endcase
endfunction

// After an exit or a deny, AXI, stream and raw flit traffic must move again both ways
task automatic storm_expect_resume(input string when);
  int unsigned earlier[6];
  bit moved;
  int waited = 0;
  for (int k = 0; k < 6; k++) earlier[k] = storm_progress(k);
  do begin
    wait_lclk(16);
    waited += 16;
    moved = 1;
    for (int k = 0; k < 6; k++) moved &= storm_progress(k) != earlier[k];
  end while (!moved && waited < STORM_RESUME_BOUND);
  if (!moved)
    tb_error($sformatf("%s: traffic did not resume within %0d cycles (axi %0d/%0d stream %0d/%0d raw %0d/%0d moved)",
                       when, STORM_RESUME_BOUND, storm_progress(0) != earlier[0],
                       storm_progress(1) != earlier[1], storm_progress(2) != earlier[2],
                       storm_progress(3) != earlier[3], storm_progress(4) != earlier[4],
                       storm_progress(5) != earlier[5]));
endtask

task automatic storm_clear_errors();
  write_reg(0, CD_ERR_STS, 32'hFF);
  write_reg(1, CD_ERR_STS, 32'hFF);
endtask

// Stop new work, let everything in flight arrive, then feed again
task automatic storm_settle(input string when, output bit ok);
  feeding = 0;
  wait_lclk(40);
  drain(DRAIN_CYCLES, ok);
  if (!ok) tb_error($sformatf("%s: traffic did not drain", when));
endtask

// One feeder for the whole test, so feeding can stop and start again at any moment
task automatic storm_feeder();
  forever begin
    wait (feeding);
    feed_traffic();
  end
endtask

// Every dead lane is out of B's receive map and A to B still runs at x16 on the spares
task automatic storm_check_lanes(input string when);
  logic [31:0] status_a;
  logic [31:0] status_b;
  logic [31:0] lanes;
  read_reg(0, CD_LINK_STS, status_a);
  read_reg(1, CD_LINK_STS, status_b);
  read_reg(1, CD_LANE_STS, lanes);
  if (status_a[7:4] != 4'd0 || status_b[7:4] != 4'd0)
    tb_error($sformatf("%s: widths A %0d/%0d B %0d/%0d with %0d dead lanes and two spares", when,
                       status_a[5:4], status_a[7:6], status_b[5:4], status_b[7:6],
                       storm_dead.size()));
  foreach (storm_dead[d])
    if (lanes[storm_dead[d]] !== 1'b0)
      tb_error($sformatf("%s: die B CD_LANE_STS %h still shows dead lane %0d", when, lanes,
                         storm_dead[d]));
endtask

// One SLEEP or OFF handshake from a random die, with a RETRAIN write and a lane failure at
// random points of it
task automatic storm_handshake(input int round, input logic [1:0] state, input int qaccept,
                               output bit accepted, output bit landed,
                               output bit killed);
  bit ok;
  bit followed;
  bit initiator_b = 1'($urandom % 2);
  bit retrain = $urandom % 100 < 35;
  bit writer_b = 1'($urandom % 2);
  bit quiet_first = 1'($urandom % 2);
  int kill_phase = -1;
  string name = state == OFF ? "OFF" : "SLEEP";
  string when = $sformatf("power_storm round %0d %s from %s", round, name, initiator_b ? "B" : "A");
  realtime written_at = 0.0;
  longint unsigned since;
  logic [31:0] config_value;

  landed = 0;
  killed = 0;
  if (state == SLEEP && storm_dead.size() < STORM_SPARES && $urandom % 100 < 50)
    kill_phase = $urandom % 3;

  // Some requests meet a quiet link, others meet traffic that stops a little later
  if (quiet_first) begin
    bit drained;
    storm_settle(when, drained);
  end
  read_reg(initiator_b, CD_PWR_CFG, config_value);
  config_value[1:0] = state;
  write_reg(initiator_b, CD_PWR_CFG, config_value);
  fork
    begin
      if (initiator_b) die_b.qch.request(6 * qaccept, accepted);
      else die_a.qch.request(6 * qaccept, accepted);
    end
    begin
      wait_request_low(initiator_b);
      if (!quiet_first) wait_lclk($urandom % 1500);
      feeding = 0;
    end
    if (retrain) begin
      wait_request_low(initiator_b);
      wait_aclk(writer_b, $urandom % 600);
      if (handshake_open(initiator_b)) begin
        write_reg(writer_b, CD_LINK_CTRL, RETRAIN);
        written_at = $realtime;
        landed = handshake_open(initiator_b);
      end
    end
    if (kill_phase == LANE_FAIL_ENTRY) begin
      wait_request_low(initiator_b);
      wait_aclk(initiator_b, $urandom % 300);
      kill_lane(pick_live_lane(storm_dead, 1'($urandom % 2)), "during the handshake", storm_dead);
      killed = 1;
    end
  join
  $display("RESULT power_storm round=%0d state=%s initiator=%s quiet=%0d retrain=%s landed=%0d lane_phase=%0d accepted=%0d",
           round, name, initiator_b ? "B" : "A", quiet_first,
           retrain ? (writer_b == initiator_b ? "initiator" : "partner") : "none", landed,
           kill_phase, accepted);

  // Both dies agree on the outcome within the bounds
  if (accepted) begin
    if (state == OFF) begin
      lane_ab.mon.reinit_pending = 1;
      lane_ba.mon.reinit_pending = 1;
    end
    if (landed) begin
      expect_state_by(state, written_at, ACLK_NS * real'(qaccept), when);
      check_low_power(state, when);
    end else expect_power_state(state, when, 1, followed);
    check_quiet_link(200 + $urandom % 300, when);

    // New work at the closed ports may wake the link before the exit
    feeding = 1;
    if (kill_phase == LANE_FAIL_INSIDE) begin
      kill_lane(pick_live_lane(storm_dead, 0), "in the low-power state", storm_dead);
      killed = 1;
    end
    wait_lclk($urandom % 2000);
  end else begin
    realtime deny_time = initiator_b ? die_b.qch.deny_time : die_a.qch.deny_time;
    // The Q-Channel model has already reported a request left unanswered
    if (!(initiator_b ? die_b.qdeny === 1'b1 : die_a.qdeny === 1'b1)) return;
    feeding = 1;
    expect_active_since(lclk_cycle - longint'(($realtime - deny_time) / LCLK_NS), TRAIN_CYCLES,
                        when, ok);
    if (kill_phase == LANE_FAIL_INSIDE) begin
      kill_lane(pick_live_lane(storm_dead, 0), "after a deny", storm_dead);
      killed = 1;
    end
  end

  // The exit, with a lane failure while the link wakes
  since = lclk_cycle;
  fork
    qchan_withdraw(initiator_b);
    if (kill_phase == LANE_FAIL_EXIT) begin
      wait_lclk($urandom % 400);
      kill_lane(pick_live_lane(storm_dead, 0), "while the link wakes", storm_dead);
      killed = 1;
    end
  join
  expect_active_since(since, state == OFF ? 2 * TRAIN_CYCLES : TRAIN_CYCLES,
                      {when, " after the exit"}, ok);
  if (!ok) return;
  if (accepted && state == OFF) begin
    if (lane_ab.mon.reinit_pending || lane_ba.mon.reinit_pending)
      tb_error($sformatf("%s: no fresh training seen on the lanes after OFF", when));
    lane_ab.mon.reinit_pending = 0;
    lane_ba.mon.reinit_pending = 0;
  end
  storm_expect_resume(when);
endtask

// RETRAIN written on a random die while the link is ACTIVE and busy
task automatic storm_retrain(input int round);
  bit ok;
  bit on_b = 1'($urandom % 2);
  int unsigned trainings = lane_ab.mon.trainings;
  int waited = 0;
  string when = $sformatf("power_storm round %0d RETRAIN on %s", round, on_b ? "B" : "A");
  wait_lclk($urandom % 1500);
  write_reg(on_b, CD_LINK_CTRL, RETRAIN);
  while (lane_ab.mon.trainings == trainings && waited < TRAIN_CYCLES) begin
    wait_lclk(1);
    waited++;
  end
  $display("RESULT power_storm round=%0d retrain=%s started_after=%0d", round, on_b ? "B" : "A",
           waited);
  if (lane_ab.mon.trainings == trainings) tb_error($sformatf("%s: no retrain started", when));
  expect_both_active(TRAIN_CYCLES, when, ok);
  if (ok) storm_expect_resume(when);
endtask

// A pulse on one die's lrst_n is link loss: both dies go DOWN, TRAIN on either brings the link
// back with reinitialised link layers, and until the loss window closes SLVERR and cut packets
// are allowed
task automatic storm_link_reset(input int round);
  bit ok;
  bit on_b = 1'($urandom % 2);
  bit train_b = 1'($urandom % 2);
  logic [31:0] value;
  int waited = 0;
  int polls = 0;
  string when = $sformatf("power_storm round %0d lrst_n pulse on %s", round, on_b ? "B" : "A");
  wait_lclk($urandom % 1500);
  storm_loss(1);
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  if (on_b) lane_ba.mon.allow_cut = 1;
  else lane_ab.mon.allow_cut = 1;
  #0.7;
  assert_reset(on_b, 0);
  wait_lclk(20 + $urandom % 200);
  if (on_b) @(posedge aclk_b);
  else @(posedge aclk_a);
  #0.3;
  release_reset(on_b, 0);

  // Both dies DOWN until TRAIN
  for (int d = 0; d < 2; d++) begin
    do begin
      read_reg(d, CD_LINK_STS, value);
      polls++;
    end while (value[3:1] != CD_LST_DOWN && polls < 1000);
    if (value[3:1] != CD_LST_DOWN)
      tb_error($sformatf("%s: die %s CD_LINK_STS %h, expected DOWN", when, d ? "B" : "A", value));
  end
  read_reg(on_b, CD_ERR_STS, value);
  if (!value[CD_ERR_LINK_DOWN_BIT])
    tb_error($sformatf("%s: die %s CD_ERR_STS %h lacks LINK_DOWN after its link domain reset from ACTIVE",
                       when, on_b ? "B" : "A", value));
  write_reg(train_b, CD_LINK_CTRL, TRAIN);
  expect_both_active(TRAIN_CYCLES, when, ok);
  $display("RESULT power_storm round=%0d lrst_n=%s train=%s active=%0d", round, on_b ? "B" : "A",
           train_b ? "B" : "A", ok);
  if (!ok) return;
  if (lane_ab.mon.reinit_pending || lane_ba.mon.reinit_pending)
    tb_error($sformatf("%s: no fresh training seen on the lanes", when));
  lane_ab.mon.reinit_pending = 0;
  lane_ba.mon.reinit_pending = 0;

  // Work begun in the window is answered or lost before it closes, as in test_reset_one
  feeding = 0;
  while (!sources_idle() && waited < 40000) begin
    wait_lclk(16);
    waited += 16;
  end
  wait_lclk(3000);
  lane_ab.mon.allow_cut = 0;
  lane_ba.mon.allow_cut = 0;
  storm_loss(0);
  storm_settle(when, ok);
  if (!ok) return;
  feeding = 1;
  storm_expect_resume(when);
endtask

// +ROUNDS sets the number of events
task automatic test_power_storm();
  bit ok;
  int rounds = 8;
  int qaccept = $urandom % 2 == 0 ? 1024 : 4096;
  int counts[4] = '{0, 0, 0, 0};
  int accepts[2] = '{0, 0};
  int landed_count = 0;
  int kills = 0;
  logic [31:0] value;
  void'($value$plusargs("ROUNDS=%d", rounds));
  watchdog_cycles = 100000 + longint'(rounds) * 80000;
  reset_both();
  if ($urandom % 2 == 1) clear_standby_enable();
  read_reg(0, CD_PWR_TMR, value);
  write_reg(0, CD_PWR_TMR, {value[31:16], 16'(qaccept)});
  write_reg(1, CD_PWR_TMR, {value[31:16], 16'(qaccept)});
  bring_up_both_auto(ok);
  if (!ok) begin
    tb_error("link did not come up");
    return;
  end
  read_reg(0, CD_PWR_CFG, value);
  $display("RESULT power_storm qaccept=%0d standby=%0d", qaccept, value[2]);
  storm_rates();
  feeding = 1;
  fork
    storm_feeder();
  join_none

  for (int round = 0; round < rounds; round++) begin
    int pick = $urandom % 100;
    int kind = pick < 45 ? STORM_SLEEP : pick < 65 ? STORM_OFF : pick < 80 ? STORM_RETRAIN :
        STORM_LINK_RESET;
    string when = $sformatf("power_storm round %0d", round);
    realtime start = $realtime;
    logic [31:0] retrains_before;
    logic [31:0] retrains_after;
    bit accepted = 0;
    bit landed = 0;
    bit killed = 0;
    counts[kind]++;
    storm_clear_errors();
    read_reg(1, CD_RETRAINS, retrains_before);
    wait_lclk(200 + $urandom % 2000);
    case (kind)
      STORM_SLEEP: storm_handshake(round, SLEEP, qaccept, accepted, landed, killed);
      STORM_OFF: storm_handshake(round, OFF, qaccept, accepted, landed, killed);
      STORM_RETRAIN: storm_retrain(round);
      default: storm_link_reset(round);
    endcase
    if (error_count != 0) break;
    if (kind <= STORM_OFF && accepted) accepts[kind]++;
    if (landed) landed_count++;
    if (killed) kills++;

    // The round's own checks, on a drained link
    storm_settle(when, ok);
    if (!ok) break;
    read_reg(1, CD_RETRAINS, retrains_after);
    storm_check_lanes(when);
    if (killed && retrains_after == retrains_before)
      tb_error($sformatf("%s: a lane died around SLEEP and no retrain followed", when));
    if (kind != STORM_LINK_RESET && !(kind == STORM_OFF && accepted)) begin
      expect_no_link_down(when);
      if (link_layer_resets(start) != 0)
        tb_error($sformatf("%s: TRAIN_REQ with the link-layer-reset flag, with no link loss or OFF",
                           when));
    end
    if (fec_on()) check_fec_mode(when);
    feeding = 1;
  end

  feeding = 0;
  drain(DRAIN_CYCLES, ok);
  storm_outside_errors += storm_axi_errors() - storm_errors_mark;
  $display("RESULT power_storm rounds=%0d sleep=%0d/%0d off=%0d/%0d retrain=%0d lrst=%0d landed_retrains=%0d dead_lanes=%0d",
           rounds, accepts[0], counts[0], accepts[1], counts[1], counts[2], counts[3],
           landed_count, kills);
  $display("RESULT power_storm slverr outside_loss=%0d writes=%0d/%0d reads=%0d/%0d cut_packets=%0d/%0d raw_dropped=%0d/%0d",
           storm_outside_errors, axi_ab.slverr_writes, axi_ba.slverr_writes, axi_ab.slverr_reads,
           axi_ba.slverr_reads, stream_ab.packets_cut, stream_ba.packets_cut,
           flit_ab.flits_dropped, flit_ba.flits_dropped);
  if (storm_outside_errors != 0)
    tb_error($sformatf("%0d error responses at s_axi outside every link-loss window",
                       storm_outside_errors));
endtask
