// Tests of two link events that meet: lane failures, retrains and width changes against SLEEP

localparam int LANE_FAIL_ENTRY = 0;
localparam int LANE_FAIL_INSIDE = 1;
localparam int LANE_FAIL_EXIT = 2;
localparam logic [31:0] WPOL_X4_AT_50 = 32'h0010_3264;
localparam logic [5:0] SB_TRAIN_REQ = 6'h03;
localparam logic [5:0] SB_PWR_ACCEPT = 6'h09;
localparam logic [5:0] SB_PWR_ABORT = 6'h0B;
localparam logic [5:0] SB_WAKE = 6'h0C;

task automatic wait_request_low(input bit on_b);
  if (on_b) wait (die_b.qch.qreqn === 1'b0);
  else wait (die_a.qch.qreqn === 1'b0);
endtask

// Request made and not yet answered
function automatic bit handshake_open(bit on_b);
  if (on_b) return die_b.qch.qreqn === 1'b0 && die_b.qch.qacceptn === 1'b1 && die_b.qch.qdeny === 1'b0;
  return die_a.qch.qreqn === 1'b0 && die_a.qch.qacceptn === 1'b1 && die_a.qch.qdeny === 1'b0;
endfunction

task automatic clear_standby_enable();
  logic [31:0] power;
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[2] = 1'b0;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
endtask

// Both dies report the power state, and every lane requests it. Without `enforce` a partner
// that does not follow is only noted.
task automatic expect_power_state(input logic [1:0] state, input string when, input bit enforce,
                                  output bit followed);
  logic [31:0] value;
  followed = 1;
  for (int d = 0; d < 2; d++) begin
    longint unsigned start = lclk_cycle;
    do read_reg(d, CD_LINK_STS, value);
    while ((value[9:8] !== state || value[0]) && lclk_cycle - start < 5000);
    if (value[9:8] !== state || value[0]) begin
      followed = 0;
      if (enforce)
        tb_error($sformatf("%s: die %s CD_LINK_STS %h, expected power state %0d", when,
                           d ? "B" : "A", value, state));
      else
        tb_note($sformatf("%s: die %s CD_LINK_STS %h, not in power state %0d", when,
                          d ? "B" : "A", value, state));
    end
  end
  if (enforce || followed) check_low_power(state, when);
endtask

task automatic expect_both_active(input int max_cycles, input string when, output bit ok);
  bit ok_a;
  bit ok_b;
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, max_cycles, ok_a);
  die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, max_cycles, ok_b);
  ok = ok_a && ok_b;
  if (!ok) tb_error($sformatf("%s: link not ACTIVE on both dies (A %0d, B %0d)", when, ok_a, ok_b));
endtask

// None of these events is a link loss, so CD_ERR_STS.LINK_DOWN must stay clear
task automatic expect_no_link_down(input string test);
  logic [31:0] errors_a;
  logic [31:0] errors_b;
  die_a.apb.apb_read(CD_ERR_STS, errors_a);
  die_b.apb.apb_read(CD_ERR_STS, errors_b);
  $display("RESULT %s CD_ERR_STS A=%h B=%h", test, errors_a, errors_b);
  if (errors_a[CD_ERR_LINK_DOWN_BIT] || errors_b[CD_ERR_LINK_DOWN_BIT])
    tb_error($sformatf("%s: CD_ERR_STS.LINK_DOWN set (A %h, B %h) without a link loss", test,
                       errors_a, errors_b));
endtask

// Both dies ACTIVE within `bound` lclk cycles of a cycle already past
task automatic expect_active_since(input longint unsigned since, input int bound, input string when,
                                   output bit ok);
  logic [31:0] status_a;
  logic [31:0] status_b;
  do begin
    read_reg(0, CD_LINK_STS, status_a);
    read_reg(1, CD_LINK_STS, status_b);
    ok = status_a[0] && status_b[0];
  end while (!ok && lclk_cycle - since <= longint'(bound));
  $display("RESULT %s both ACTIVE %0d cycles after the wake began (bound %0d)", when,
           lclk_cycle - since, bound);
  if (!ok)
    tb_error($sformatf("%s: link not ACTIVE on both dies %0d cycles after the wake began (A %h, B %h)",
                       when, bound, status_a, status_b));
endtask

// TRAIN_REQ with the link-layer-reset flag from either die since a time
function automatic int link_layer_resets(realtime from_time);
  return sb_ab.count_frames(SB_TRAIN_REQ, 48'h1, from_time, $realtime + 1.0) +
      sb_ba.count_frames(SB_TRAIN_REQ, 48'h1, from_time, $realtime + 1.0);
endfunction

// The first data flit logged from an index on must continue the sequence: the next new flit or a
// replay of one still unacknowledged
function automatic void expect_sequence_kept(string when, bit from_b, int index,
                                             logic [7:0] next_seq);
  flit_entry_t sent[$];
  if (from_b) sent = lane_ba.mon.flit_log;
  else sent = lane_ab.mon.flit_log;
  for (int i = index; i < sent.size(); i++) begin
    if (sent[i].type_byte[1:0] != 2'd1) continue;
    if (8'(next_seq - sent[i].seq) > 8'd32)
      tb_error($sformatf("%s: first data flit from %s after the wake carries sequence %0d, expected %0d or a replay",
                         when, from_b ? "B" : "A", sent[i].seq, next_seq));
    return;
  end
endfunction

function automatic void expect_no_slverr(string test);
  int unsigned errors = die_a.axi.b_errors + die_a.axi.r_errors + die_b.axi.b_errors +
      die_b.axi.r_errors;
  $display("RESULT %s error responses at s_axi A=%0d/%0d B=%0d/%0d", test, die_a.axi.b_errors,
           die_a.axi.r_errors, die_b.axi.b_errors, die_b.axi.r_errors);
  if (errors != 0) tb_error($sformatf("%s: %0d error responses at s_axi without a link loss", test, errors));
endfunction

task automatic round_traffic(output bit ok);
  start_mixed_traffic(12, 2, 2);
  drain(DRAIN_CYCLES * 2, ok);
endtask

// A transmit lane of A that carries a logical lane and is still alive
function automatic int pick_live_lane(int dead[$], bit lane_zero);
  int physical;
  int logical = lane_zero ? 0 : $urandom % lane_ab.mon.link_width;
  for (int tries = 0; tries < 64; tries++) begin
    bit taken = 0;
    physical = lane_ab.mon.logical_to_physical[logical];
    foreach (dead[d]) taken |= dead[d] == physical;
    if (!taken) return physical;
    logical = $urandom % lane_ab.mon.link_width;
  end
  return physical;
endfunction

task automatic kill_lane(input int physical, input string when, ref int dead[$]);
  lane_ab.dead_from[physical] = longint'(lane_ab.cycle) + 1;
  dead.push_back(physical);
  tb_note($sformatf("A transmit lane %0d fails %s", physical, when));
endtask

// A transmit lane of A dies while a SLEEP request is being answered, while both dies sleep, or
// while they wake. STANDBY is off, so the lanes are at P0 with idle beats when the request comes.
// Two failures are repaired onto the spares and the third drops A to B to x8. A retrain keeps
// sequence numbers, so the monitors fail a wake that reinitialises the link layers. With +QUEUED
// both dies get new AXI and stream work while the link sleeps, so the wake meets it.
task automatic test_event_sleep_lane();
  bit ok;
  bit accepted;
  bit followed;
  bit queued = $test$plusargs("QUEUED");
  int dead[$];
  int accepts = 0;
  realtime trained_at;
  logic [31:0] errors_a;
  logic [31:0] errors_b;
  logic [31:0] status_a;
  logic [31:0] status_b;
  logic [31:0] lanes;
  link_counters_t a;
  link_counters_t b;
  reset_both();
  clear_standby_enable();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  trained_at = $realtime;
  flit_logs_on();
  for (int step = 0; step < 3; step++) begin
    bit initiator_b = step % 2;
    int phase = (seed + step) % 3;
    int expected_code = step == 2 ? 1 : 0;
    string phase_name = phase == LANE_FAIL_ENTRY ? "entry" : phase == LANE_FAIL_INSIDE ? "inside" : "exit";
    string when = $sformatf("step %0d", step);
    longint unsigned wake_cycle;
    realtime wake_time;
    int index_ab;
    int index_ba;
    logic [7:0] next_ab;
    logic [7:0] next_ba;
    round_traffic(ok);
    if (!ok) return;
    wait_lclk(200 + $urandom % 300);

    fork
      qchan(initiator_b, SLEEP, accepted);
      if (phase == LANE_FAIL_ENTRY) begin
        // Logical lane 0 carries the type byte, so its garbage is framed at once
        wait_request_low(initiator_b);
        wait_aclk(initiator_b, $urandom % 300);
        kill_lane(pick_live_lane(dead, 1), "during the SLEEP handshake", dead);
      end
    join
    if (accepted) begin
      accepts++;
      expect_power_state(SLEEP, $sformatf("step %0d", step), 1, followed);
    end
    if (phase == LANE_FAIL_INSIDE) begin
      wait_lclk(300);
      kill_lane(pick_live_lane(dead, 0), accepted ? "in SLEEP" : "after a deny", dead);
      wait_lclk(600);
    end

    // Sequence state and time at the start of the wake
    wake_cycle = lclk_cycle;
    wake_time = $realtime;
    index_ab = lane_ab.mon.flit_log.size();
    index_ba = lane_ba.mon.flit_log.size();
    next_ab = lane_ab.mon.next_seq;
    next_ba = lane_ba.mon.next_seq;

    // Work at both closed ports, so the partner's own work may wake the link first
    if (queued) begin
      start_mixed_traffic(12, 2, 0);
      wait_lclk(20 + $urandom % 200);
    end

    fork
      qchan_withdraw(initiator_b);
      if (phase == LANE_FAIL_EXIT) begin
        wait_lclk($urandom % 400);
        kill_lane(pick_live_lane(dead, 0), "while the link wakes", dead);
      end
    join
    $display("RESULT event_sleep_lane step=%0d initiator=%s phase=%s accepted=%0d queued=%0d dead_lane=%0d",
             step, initiator_b ? "B" : "A", phase_name, accepted, queued, dead[step]);
    expect_active_since(wake_cycle, TRAIN_CYCLES, $sformatf("event_sleep_lane %s", when), ok);
    if (!ok) return;

    // Traffic finds the dead lane if the wake did not, and the link must end up repaired
    round_traffic(ok);
    if (!ok) return;
    expect_sequence_kept(when, 0, index_ab, next_ab);
    expect_sequence_kept(when, 1, index_ba, next_ba);
    if (link_layer_resets(wake_time) != 0)
      tb_error($sformatf("%s: TRAIN_REQ with the link-layer-reset flag after the wake", when));
    die_a.apb.apb_read(CD_LINK_STS, status_a);
    die_b.apb.apb_read(CD_LINK_STS, status_b);
    die_b.apb.apb_read(CD_LANE_STS, lanes);
    $display("RESULT event_sleep_lane step=%0d tx_width_a=%0d rx_width_b=%0d lane_sts_b=%h", step,
             status_a[5:4], status_b[7:6], lanes);
    if (status_a[5:4] != 2'(expected_code) || status_b[7:6] != 2'(expected_code))
      tb_error($sformatf("after %0d failures A->B runs at codes %0d/%0d, expected %0d", step + 1,
                         status_a[5:4], status_b[7:6], expected_code));
    if (status_a[7:6] != 2'd0 || status_b[5:4] != 2'd0)
      tb_error("B->A left x16 although its lanes are sound");
    foreach (dead[d])
      if (lanes[dead[d]] !== 1'b0)
        tb_error($sformatf("die B CD_LANE_STS %h still shows dead lane %0d", lanes, dead[d]));
    if (fec_on()) check_fec_mode($sformatf("event_sleep_lane %s", when));
  end

  // Flit counts only. The monitor frames a dead lane's garbage from the moment the transmitter
  // sends SYNC, but cannot tell whether the far receiver found that SYNC, so the CRC and NAK
  // counts of this test have no exact expectation.
  drain(DRAIN_CYCLES, ok);
  wait_lclk(500);
  read_link_counters(0, a);
  read_link_counters(1, b);
  $display("RESULT event_sleep_lane A: tx_flits %0d rx_flits %0d crc %0d naks_tx %0d retrains %0d; B: tx_flits %0d rx_flits %0d crc %0d naks_tx %0d retrains %0d",
           a.tx_flits, a.rx_flits, a.crc_errors, a.naks_tx, a.retrains, b.tx_flits, b.rx_flits,
           b.crc_errors, b.naks_tx, b.retrains);
  check_range("A CD_TX_FLITS", a.tx_flits, lane_ab.mon.data_flits, lane_ab.mon.data_flits);
  check_range("B CD_TX_FLITS", b.tx_flits, lane_ba.mon.data_flits, lane_ba.mon.data_flits);
  check_range("B CD_RX_FLITS", b.rx_flits, lane_ab.mon.data_flits - lane_ab.mon.replayed_flits,
              lane_ab.mon.data_flits - lane_ab.mon.replayed_flits);
  check_range("A CD_RX_FLITS", a.rx_flits, lane_ba.mon.data_flits - lane_ba.mon.replayed_flits,
              lane_ba.mon.data_flits - lane_ba.mon.replayed_flits);
  expect_no_link_down("event_sleep_lane");
  expect_no_slverr("event_sleep_lane");
  die_a.apb.apb_read(CD_ERR_STS, errors_a);
  die_b.apb.apb_read(CD_ERR_STS, errors_b);
  if (errors_a[CD_ERR_SLVERR_BIT] || errors_b[CD_ERR_SLVERR_BIT])
    tb_error("CD_ERR_STS.SLVERR set without a link loss");
  $display("RESULT event_sleep_lane accepts=%0d of 3 link_layer_resets=%0d", accepts,
           link_layer_resets(trained_at));
  if (link_layer_resets(trained_at) != 0)
    tb_error("TRAIN_REQ with the link-layer-reset flag after bring-up, with no link loss");
  lane_ab.mon.keep_log = 0;
  lane_ba.mon.keep_log = 0;
endtask

// RETRAIN is written on the initiator or the partner of a SLEEP request at one point of the
// handshake per round, and each write is judged afterwards from the frame times in the sideband
// log. The partner is committed from the start of its PWR_ACCEPT on the wire, and the initiator
// once it has received that frame, which can be no earlier than its last bit on the wire and no
// later than its own QACCEPTn. A write within SB_COMMIT_MARGIN of either moment may go either
// way, because the specification gives no time for taking a frame or a register write.
localparam realtime SB_COMMIT_MARGIN = 160.0;
localparam realtime LCLK_NS = 2.083;

// Points of a round
localparam int QRET_INITIATOR_EARLY = 0;
localparam int QRET_INITIATOR_ASKED = 1;
localparam int QRET_INITIATOR_LATE = 2;
localparam int QRET_PARTNER_EARLY = 3;
localparam int QRET_PARTNER_DURING = 4;
localparam int QRET_PARTNER_ASKED = 5;
localparam int QRET_PARTNER_LATE = 6;
localparam int QRET_POINTS = 7;
localparam int QRET_ROUNDS = 9;
localparam int QRET_EITHER = -1;

typedef struct {
  realtime request_start;
  realtime request_end;
  realtime accept_start;
  realtime accept_end;
} qret_frames_t;

function automatic string qret_point_name(int point);
  case (point)
    QRET_INITIATOR_EARLY: return "initiator_before_pwr_req";
    QRET_INITIATOR_ASKED: return "initiator_before_pwr_accept";
    QRET_INITIATOR_LATE: return "initiator_committed";
    QRET_PARTNER_EARLY: return "partner_before_pwr_req";
    QRET_PARTNER_DURING: return "partner_during_pwr_req";
    QRET_PARTNER_ASKED: return "partner_before_pwr_accept";
    QRET_PARTNER_LATE: return "partner_committed";
    default: return "none";
  endcase
endfunction

// lclk cycles from the last bit of PWR_ACCEPT on the wire to a late write on the initiator.
// Every seed takes two of them, so seeds 1 to 16 take each one twice.
function automatic int qret_late_offset(int index);
  int offsets[16] = '{0, 16, 40, 64, 96, 128, 200, 300, 450, 600, 800, 1000, 1250, 1500, 1750, 2000};
  return offsets[index % 16];
endfunction

function automatic bit request_denied(bit on_b);
  return on_b ? die_b.qch.qdeny === 1'b1 : die_a.qch.qdeny === 1'b1;
endfunction

// Start (or with `whole` the end) of the next frame of an opcode on the wire, or -1 when the
// request is denied first or nothing comes within 40,000 cycles
task automatic wait_request_frame(input bit from_b, input logic [5:0] opcode, input bit whole,
                                  input bit initiator_b, output realtime at);
  int waited = 0;
  at = -1.0;
  while (!(from_b ? sb_ba.sending(opcode) : sb_ab.sending(opcode))) begin
    if (request_denied(initiator_b) || waited >= 40000) return;
    wait_lclk(1);
    waited++;
  end
  at = from_b ? sb_ba.frame_start : sb_ab.frame_start;
  if (!whole) return;
  while (from_b ? sb_ba.sending(opcode) : sb_ab.sending(opcode)) wait_lclk(1);
  at = from_b ? sb_ba.frames[sb_ba.frames.size() - 1].end_time
              : sb_ab.frames[sb_ab.frames.size() - 1].end_time;
endtask

function automatic realtime frame_end_after(bit from_b, logic [5:0] opcode, realtime after);
  int index = from_b ? sb_ba.find(opcode, after) : sb_ab.find(opcode, after);
  if (index < 0) return -1.0;
  return from_b ? sb_ba.frames[index].end_time : sb_ab.frames[index].end_time;
endfunction

// Both dies in a power state within a time in ns after `since`
task automatic expect_state_by(input logic [1:0] state, input realtime since, input realtime limit,
                               input string when);
  logic [31:0] status_a;
  logic [31:0] status_b;
  bit ok;
  do begin
    read_reg(0, CD_LINK_STS, status_a);
    read_reg(1, CD_LINK_STS, status_b);
    ok = status_a[9:8] == state && status_b[9:8] == state;
  end while (!ok && $realtime - since <= limit);
  $display("RESULT %s both in power state %0d %0.0f ns after the RETRAIN write (bound %0.0f ns)",
           when, state, $realtime - since, limit);
  if (!ok)
    tb_error($sformatf("%s: CD_LINK_STS A %h B %h, expected power state %0d on both dies within %0.0f ns",
                       when, status_a, status_b, state, limit));
endtask

// Where a write fell among the frames of the handshake
function automatic int qret_landed(bit writer_is_partner, realtime written, qret_frames_t frames);
  if (frames.request_start < 0.0 || written < frames.request_start)
    return writer_is_partner ? QRET_PARTNER_EARLY : QRET_INITIATOR_EARLY;
  if (!writer_is_partner)
    return frames.accept_end < 0.0 || written < frames.accept_end ? QRET_INITIATOR_ASKED
                                                                  : QRET_INITIATOR_LATE;
  if (frames.request_end < 0.0 || written < frames.request_end) return QRET_PARTNER_DURING;
  if (frames.accept_start < 0.0 || written < frames.accept_start) return QRET_PARTNER_ASKED;
  return QRET_PARTNER_LATE;
endfunction

// Outcome of the request for a RETRAIN written at `written`: 0 deny, 1 accept or QRET_EITHER.
// A partner that retrains before PWR_REQ has begun is in no handshake yet, and whether the
// initiator then still asks is not specified.
function automatic int qret_expected(bit writer_is_partner, realtime written, qret_frames_t frames,
                                     realtime entered);
  if (writer_is_partner) begin
    if (frames.request_start < 0.0 || written < frames.request_start) return QRET_EITHER;
    if (frames.accept_start < 0.0 || written < frames.accept_start - SB_COMMIT_MARGIN) return 0;
    if (written <= frames.accept_start + SB_COMMIT_MARGIN) return QRET_EITHER;
    return 1;
  end
  if (frames.accept_end < 0.0 || written < frames.accept_end - SB_COMMIT_MARGIN) return 0;
  if (written > frames.accept_end + SB_COMMIT_MARGIN || (entered >= 0.0 && written > entered))
    return 1;
  return QRET_EITHER;
endfunction

function automatic int train_requests(bit from_b, realtime from_time, realtime to_time);
  return from_b ? sb_ba.count_frames(SB_TRAIN_REQ, '0, from_time, to_time)
                : sb_ab.count_frames(SB_TRAIN_REQ, '0, from_time, to_time);
endfunction

// After a deny both dies retrain and are ACTIVE within TRAIN_CYCLES of QDENY
task automatic expect_retrain_after_deny(input realtime written_at, input realtime deny_time,
                                         input string when, output bit ok);
  longint unsigned deny_cycle = lclk_cycle - longint'(($realtime - deny_time) / LCLK_NS);
  logic [31:0] status_a;
  logic [31:0] status_b;
  int from_a;
  int from_b;
  ok = 0;
  do begin
    from_a = train_requests(0, written_at, $realtime + 1.0);
    from_b = train_requests(1, written_at, $realtime + 1.0);
    if (from_a > 0 && from_b > 0) break;
    wait_lclk(16);
  end while (lclk_cycle - deny_cycle <= longint'(TRAIN_CYCLES));
  if (from_a == 0 || from_b == 0) begin
    tb_error($sformatf("%s: no retrain after the deny (TRAIN_REQ from A %0d, from B %0d)", when,
                       from_a, from_b));
    return;
  end

  // The die that receives TRAIN_REQ leaves ACTIVE a few cycles after its last bit
  wait_lclk(200);
  do begin
    read_reg(0, CD_LINK_STS, status_a);
    read_reg(1, CD_LINK_STS, status_b);
    ok = status_a[0] && status_b[0];
  end while (!ok && lclk_cycle - deny_cycle <= longint'(TRAIN_CYCLES));
  $display("RESULT %s retrained, both ACTIVE %0d cycles after QDENY (bound %0d)", when,
           lclk_cycle - deny_cycle, TRAIN_CYCLES);
  if (!ok)
    tb_error($sformatf("%s: link not ACTIVE on both dies %0d cycles after QDENY (A %h, B %h)", when,
                       TRAIN_CYCLES, status_a, status_b));
endtask

// One SLEEP request from `initiator_b` with RETRAIN written at `point`. With `crossing` the
// partner writes first and QREQn falls `delay` aclk cycles later, so PWR_REQ can meet the
// partner's TRAIN_REQ on the sideband. For a late write on the initiator `delay` is in lclk
// cycles after the last bit of PWR_ACCEPT.
task automatic qchan_retrain_round(input int round, input int point, input bit crossing,
                                   input bit initiator_b, input int delay, input int qaccept,
                                   output int landed, output int outcome, output bit ok);
  bit writer_is_partner = point >= QRET_PARTNER_EARLY;
  bit writer_b = initiator_b ^ writer_is_partner;
  bit accepted;
  realtime written_at = -1.0;
  realtime requested;
  realtime entered;
  longint unsigned exit_cycle;
  qret_frames_t frames;
  int expected = QRET_EITHER;
  int late_train;
  string when = $sformatf("event_qchan_retrain round %0d", round);
  landed = -1;
  outcome = -1;
  round_traffic(ok);
  if (!ok) return;
  wait_lclk(200 + $urandom % 300);

  // Two slow far reads of the initiator hold its PWR_REQ back, so an early write comes first
  if (point == QRET_INITIATOR_EARLY || (point == QRET_PARTNER_EARLY && !crossing)) begin
    if (initiator_b) begin
      die_a.mem.read_latency = 2000;
      die_b.axi.axi_read(8'd3, REGION_BASIC + 48'h8000, 0, 6, BURST_INCR);
      die_b.axi.axi_read(8'd4, REGION_BASIC + 48'h8040, 3, 6, BURST_INCR);
    end else begin
      die_b.mem.read_latency = 2000;
      die_a.axi.axi_read(8'd3, REGION_BASIC + 48'h8000, 0, 6, BURST_INCR);
      die_a.axi.axi_read(8'd4, REGION_BASIC + 48'h8040, 3, 6, BURST_INCR);
    end
    wait_lclk(100);
  end

  fork
    begin
      // The APB write takes four cycles
      if (crossing) wait_aclk(initiator_b, 4 + delay);
      qchan(initiator_b, SLEEP, accepted);
    end
    begin
      realtime mark = 0.0;
      if (!crossing) wait_request_low(initiator_b);
      case (point)
        QRET_INITIATOR_EARLY, QRET_PARTNER_EARLY: if (!crossing) wait_aclk(writer_b, $urandom % 100);
        QRET_INITIATOR_ASKED: begin
          wait_request_frame(initiator_b, SB_PWR_REQ, 0, initiator_b, mark);
          if (mark >= 0.0) wait_aclk(writer_b, 240 + $urandom % 120);
        end
        QRET_PARTNER_DURING: begin
          wait_request_frame(initiator_b, SB_PWR_REQ, 0, initiator_b, mark);
          if (mark >= 0.0) wait_aclk(writer_b, 24 + $urandom % 180);
        end
        QRET_PARTNER_ASKED: begin
          wait_request_frame(initiator_b, SB_PWR_REQ, 1, initiator_b, mark);
          if (mark >= 0.0) wait_aclk(writer_b, $urandom % 40);
        end
        QRET_PARTNER_LATE: begin
          wait_request_frame(!initiator_b, SB_PWR_ACCEPT, 0, initiator_b, mark);
          if (mark >= 0.0) wait_aclk(writer_b, 24 + $urandom % 300);
        end
        default: begin
          wait_request_frame(!initiator_b, SB_PWR_ACCEPT, 1, initiator_b, mark);
          if (mark >= 0.0) wait_lclk(delay);
        end
      endcase

      // A deny that came first leaves nothing to race
      if (mark >= 0.0 && !request_denied(initiator_b)) begin
        write_reg(writer_b, CD_LINK_CTRL, RETRAIN);
        written_at = $realtime;
      end
    end
  join
  die_a.mem.read_latency = 4;
  die_b.mem.read_latency = 4;

  // A frame enters the log only when whole, so let the one under way finish
  #(FRAME_NS + 100.0);

  // Frame times of this request
  requested = initiator_b ? die_b.qch.request_time : die_a.qch.request_time;
  frames.request_start = initiator_b ? sb_ba.first_frame(SB_PWR_REQ, requested)
                                     : sb_ab.first_frame(SB_PWR_REQ, requested);
  frames.request_end = frame_end_after(initiator_b, SB_PWR_REQ, requested);
  frames.accept_start = initiator_b ? sb_ab.first_frame(SB_PWR_ACCEPT, requested)
                                    : sb_ba.first_frame(SB_PWR_ACCEPT, requested);
  frames.accept_end = frame_end_after(!initiator_b, SB_PWR_ACCEPT, requested);
  entered = -1.0;
  if (accepted) entered = initiator_b ? die_b.qch.accept_time : die_a.qch.accept_time;
  outcome = accepted;
  if (written_at >= 0.0) begin
    landed = qret_landed(writer_is_partner, written_at, frames);
    expected = qret_expected(writer_is_partner, written_at, frames, entered);
  end
  $display("RESULT event_qchan_retrain round=%0d initiator=%s point=%0s%0s landed=%0s delay=%0d written_ns=%0.0f pwr_req_ns=%0.0f/%0.0f pwr_accept_ns=%0.0f/%0.0f qacceptn_ns=%0.0f expected=%0s outcome=%0s",
           round, initiator_b ? "B" : "A", qret_point_name(point), crossing ? "_crossing" : "",
           qret_point_name(landed), delay, written_at, frames.request_start,
           frames.request_end, frames.accept_start, frames.accept_end, entered,
           expected == QRET_EITHER ? "either" : expected ? "accept" : "deny",
           accepted ? "accept" : "deny");
  if (written_at < 0.0) tb_error($sformatf("%s: no RETRAIN written", when));
  else if (landed != point)
    tb_note($sformatf("%s: RETRAIN meant for %0s landed at %0s", when, qret_point_name(point),
                      qret_point_name(landed)));
  if (expected != QRET_EITHER && accepted != expected)
    tb_error($sformatf("%s: RETRAIN at %0s, expected %0s, got %0s", when, qret_point_name(landed),
                       expected ? "accept" : "deny", accepted ? "accept" : "deny"));

  // Both dies agree: both in SLEEP with quiet lanes, or both retrained and ACTIVE
  if (accepted) begin
    bit in_handshake = written_at >= 0.0 && frames.request_start >= 0.0 &&
        written_at >= frames.request_start;
    expect_state_by(SLEEP, in_handshake ? written_at : $realtime, ACLK_NS * real'(qaccept), when);
    check_low_power(SLEEP, when);
    check_quiet_link(1000, when);
    if (written_at >= 0.0 && !in_handshake &&
        (train_requests(0, written_at, frames.accept_start) == 0 ||
         train_requests(1, written_at, frames.accept_start) == 0))
      tb_error($sformatf("%s: RETRAIN before PWR_REQ, SLEEP accepted without a retrain before it",
                         when));
  end else begin
    realtime deny_time = initiator_b ? die_b.qch.deny_time : die_a.qch.deny_time;
    expect_retrain_after_deny(written_at, deny_time, when, ok);
    if (!ok) return;
  end

  // Exit. A retrain that waited for SLEEP is served by the wake, which sends no TRAIN_REQ.
  exit_cycle = lclk_cycle;
  qchan_withdraw(initiator_b);
  expect_active_since(exit_cycle, TRAIN_CYCLES, {when, " after the exit"}, ok);
  if (!ok) return;
  if (accepted) begin
    wait_lclk(3000);
    late_train = train_requests(0, frames.accept_start, $realtime) +
        train_requests(1, frames.accept_start, $realtime);
    if (late_train != 0)
      tb_error($sformatf("%s: %0d TRAIN_REQ frames after PWR_ACCEPT began, expected the wake alone",
                         when, late_train));
  end
endtask

task automatic test_event_qchan_retrain();
  bit ok;
  bit standby = seed % 2;
  bit on_initiator = 1;
  bit on_partner = 1;
  string writer_arg;
  int points[QRET_ROUNDS] = '{QRET_INITIATOR_EARLY, QRET_INITIATOR_ASKED, QRET_INITIATOR_LATE,
                               QRET_INITIATOR_LATE, QRET_PARTNER_EARLY, QRET_PARTNER_EARLY,
                               QRET_PARTNER_DURING, QRET_PARTNER_ASKED, QRET_PARTNER_LATE};
  int reached[QRET_POINTS];
  int either_seen[2][2];
  int accepts = 0;
  realtime trained_at;
  logic [31:0] timers;
  logic [31:0] retrains_a;
  logic [31:0] retrains_b;
  link_counters_t a;
  link_counters_t b;
  watchdog_cycles = 1000000;
  if ($value$plusargs("WRITER=%s", writer_arg)) begin
    on_initiator = writer_arg == "initiator";
    on_partner = writer_arg == "partner";
  end
  foreach (reached[p]) reached[p] = 0;
  either_seen = '{'{0, 0}, '{0, 0}};
  reset_both();
  if (!standby) clear_standby_enable();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  trained_at = $realtime;
  die_a.apb.apb_read(CD_PWR_TMR, timers);

  for (int round = 0; round < QRET_ROUNDS; round++) begin
    int point = points[round];
    bit writer_is_partner = point >= QRET_PARTNER_EARLY;
    bit crossing = round == 5;
    int delay = point == QRET_INITIATOR_LATE ? qret_late_offset(round == 2 ? seed - 1 : seed + 7) :
        crossing ? $urandom % 300 : 0;
    int landed;
    int outcome;
    if (writer_is_partner ? !on_partner : !on_initiator) continue;
    qchan_retrain_round(round, point, crossing, (round + seed) % 2, delay, timers[15:0], landed,
                        outcome, ok);
    if (!ok) return;
    if (landed >= 0) reached[landed]++;
    if (landed == QRET_PARTNER_EARLY && outcome >= 0) either_seen[crossing][outcome]++;
    if (outcome == 1) accepts++;
  end

  // Traffic after the last exit, then the counters and the flags
  round_traffic(ok);
  if (!ok) return;
  drain_and_check_counters(a, b);
  expect_no_link_down("event_qchan_retrain");
  if (link_layer_resets(trained_at) != 0)
    tb_error("TRAIN_REQ with the link-layer-reset flag after bring-up, with no link loss");
  die_a.apb.apb_read(CD_RETRAINS, retrains_a);
  die_b.apb.apb_read(CD_RETRAINS, retrains_b);
  $display("RESULT event_qchan_retrain standby=%0d reached=%0d/%0d/%0d/%0d/%0d/%0d/%0d partner_before_pwr_req held deny=%0d accept=%0d crossing deny=%0d accept=%0d accepts=%0d retrains=%0d/%0d",
           standby, reached[0], reached[1], reached[2], reached[3], reached[4], reached[5],
           reached[6], either_seen[0][0], either_seen[0][1], either_seen[1][0], either_seen[1][1],
           accepts, retrains_a, retrains_b);
  for (int p = 0; p < QRET_POINTS; p++)
    if ((p >= QRET_PARTNER_EARLY ? on_partner : on_initiator) && reached[p] == 0)
      tb_error($sformatf("case not reached: no RETRAIN landed at %0s", qret_point_name(p)));
endtask

// Both directions narrow under light traffic, then a SLEEP request comes while they are narrow.
// The idle time of 2,048 cycles returns each transmitter to x16 with a width LM, and the delay
// before the request places that LM before or inside the handshake. Each seed takes two of four
// rounds. After the wake and another idle time every width must read x16, and no window may
// fail CRC, because nothing is damaged.
function automatic int width_lms_from(bit from_b, int index, realtime from_time, realtime to_time);
  flit_entry_t sent[$];
  int count = 0;
  if (from_b) sent = lane_ba.mon.flit_log;
  else sent = lane_ab.mon.flit_log;
  for (int i = index; i < sent.size(); i++)
    if (sent[i].width_lm && sent[i].start_time >= from_time && sent[i].start_time < to_time) count++;
  return count;
endfunction

function automatic int data_flits_between(bit from_b, realtime from_time, realtime to_time);
  flit_entry_t sent[$];
  int count = 0;
  if (from_b) sent = lane_ba.mon.flit_log;
  else sent = lane_ab.mon.flit_log;
  foreach (sent[i])
    if (sent[i].type_byte[1:0] == 2'd1 && sent[i].start_time >= from_time && sent[i].start_time < to_time)
      count++;
  return count;
endfunction

task automatic width_defaults();
  logic [31:0] power;
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[31:16] = 16'd16;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
  die_a.apb.apb_write(CD_WPOL_CFG, 32'h0000_0400);
  die_b.apb.apb_write(CD_WPOL_CFG, 32'h0000_0400);
  die_a.apb.apb_write(CD_WPOL_THR, 32'h0010_0C1E);
  die_b.apb.apb_write(CD_WPOL_THR, 32'h0010_0C1E);
endtask

// From the sideband and lane logs: no width LM either way from the first PWR_REQ to the answer,
// and no data flit from the partner between its PWR_ACCEPT and the next WAKE or PWR_ABORT
function automatic void check_sleep_handshake(string when, bit initiator_b, realtime answered);
  realtime requested = initiator_b ? die_b.qch.request_time : die_a.qch.request_time;
  realtime request_start = initiator_b ? sb_ba.first_frame(SB_PWR_REQ, requested)
                                       : sb_ab.first_frame(SB_PWR_REQ, requested);
  realtime accept_start = initiator_b ? sb_ab.first_frame(SB_PWR_ACCEPT, requested)
                                      : sb_ba.first_frame(SB_PWR_ACCEPT, requested);
  realtime held_until = $realtime;
  realtime wake_ab;
  realtime wake_ba;
  realtime abort;
  int lms;
  int late_flits;
  if (request_start >= 0.0) begin
    lms = width_lms_from(0, 0, request_start, answered) + width_lms_from(1, 0, request_start, answered);
    if (lms != 0)
      tb_error($sformatf("%s: %0d width LMs between PWR_REQ at %0.0f ns and the answer at %0.0f ns",
                         when, lms, request_start, answered));
  end
  if (accept_start < 0.0) return;
  wake_ab = sb_ab.first_frame(SB_WAKE, accept_start);
  wake_ba = sb_ba.first_frame(SB_WAKE, accept_start);
  abort = initiator_b ? sb_ba.first_frame(SB_PWR_ABORT, accept_start) : sb_ab.first_frame(SB_PWR_ABORT, accept_start);
  if (wake_ab >= 0.0 && wake_ab < held_until) held_until = wake_ab;
  if (wake_ba >= 0.0 && wake_ba < held_until) held_until = wake_ba;
  if (abort >= 0.0 && abort < held_until) held_until = abort;
  late_flits = data_flits_between(!initiator_b, accept_start, held_until);
  $display("RESULT %s pwr_req_ns=%0.0f pwr_accept_ns=%0.0f held_until_ns=%0.0f partner_data_flits=%0d",
           when, request_start, accept_start, held_until, late_flits);
  if (late_flits != 0)
    tb_error($sformatf("%s: die %s sent %0d data flits after its PWR_ACCEPT at %0.0f ns", when,
                       initiator_b ? "A" : "B", late_flits, accept_start));
endfunction

task automatic test_event_sleep_width();
  bit ok;
  bit accepted;
  bit followed;
  int delays[4] = '{0, 600, 1300, 1900};
  int accepts = 0;
  int narrow_accepts = 0;
  logic [31:0] status_a;
  logic [31:0] status_b;
  link_counters_t a;
  link_counters_t b;
  reset_both();
  keep_narrow_width();
  die_a.apb.apb_write(CD_WPOL_CFG, 32'd256);
  die_b.apb.apb_write(CD_WPOL_CFG, 32'd256);
  bring_up(WIDTH_X16 | SPARE_EN | WPOL_EN, ok);
  if (!ok) return;
  flit_logs_on();
  for (int pass = 0; pass < 2; pass++) begin
    int round = ((seed - 1) * 2 + pass) % 4;
    bit initiator_b = round % 2;
    logic [31:0] thresholds = round < 2 ? WPOL_X8_ONLY : WPOL_X4_AT_50;
    int width_ab;
    int width_ba;
    int unsigned changes = lane_ab.mon.width_changes + lane_ba.mon.width_changes;
    int packets = 0;
    string when = $sformatf("event_sleep_width round %0d", round);
    realtime handshake_end;
    int mark_ab;
    int mark_ba;
    int idle_lms;

    // A long idle time and short windows let light traffic narrow the link. The idle check of
    // the previous round left the register defaults.
    if (pass > 0) begin
      keep_narrow_width();
      die_a.apb.apb_write(CD_WPOL_CFG, 32'd256);
      die_b.apb.apb_write(CD_WPOL_CFG, 32'd256);
    end
    die_a.apb.apb_write(CD_WPOL_THR, thresholds);
    die_b.apb.apb_write(CD_WPOL_THR, thresholds);

    // Light traffic until both directions have narrowed
    while (!(lane_ab.mon.link_width < 16 && lane_ba.mon.link_width < 16) && packets < 200) begin
      die_a.stream_src.stream_send(8'd5, 8'd1, 8'd0, 64 + 64 * (packets % 2));
      die_b.stream_src.stream_send(8'd6, 8'd1, 8'd0, 64 + 64 * (packets % 2));
      wait_lclk(40);
      packets++;
    end
    if (!(lane_ab.mon.link_width < 16 && lane_ba.mon.link_width < 16)) begin
      tb_error($sformatf("round %0d: widths x%0d/x%0d after %0d packets, expected both narrow",
                         round, lane_ab.mon.link_width, lane_ba.mon.link_width, packets));
      return;
    end
    while (!sources_idle()) wait_lclk(1);
    wait_lclk(delays[round]);

    width_ab = lane_ab.mon.link_width;
    width_ba = lane_ba.mon.link_width;
    qchan(initiator_b, SLEEP, accepted);
    handshake_end = $realtime;
    if (accepted) begin
      accepts++;
      if (width_ab < 16 || width_ba < 16) narrow_accepts++;
      expect_power_state(SLEEP, $sformatf("round %0d", round), 1, followed);
    end
    $display("RESULT event_sleep_width round=%0d initiator=%s delay=%0d widths_at_request=x%0d/x%0d accepted=%0d switches=%0d",
             round, initiator_b ? "B" : "A", delays[round], width_ab, width_ba, accepted,
             lane_ab.mon.width_changes + lane_ba.mon.width_changes - changes);
    qchan_withdraw(initiator_b);
    expect_both_active(TRAIN_CYCLES * 2, $sformatf("round %0d after the exit", round), ok);
    if (!ok) return;
    check_sleep_handshake(when, initiator_b, handshake_end);

    // Idle at the register defaults. After the idle return no width LM may follow for four
    // windows of 1,024 cycles.
    width_defaults();
    wait_lclk(200);
    mark_ab = lane_ab.mon.flit_log.size();
    mark_ba = lane_ba.mon.flit_log.size();
    wait_lclk(4 * 1024 + 200);
    idle_lms = width_lms_from(0, mark_ab, 0.0, $realtime) + width_lms_from(1, mark_ba, 0.0, $realtime);
    if (idle_lms != 0)
      tb_error($sformatf("%s: %0d width LMs on an idle link at the register defaults", when, idle_lms));
    die_a.apb.apb_read(CD_LINK_STS, status_a);
    die_b.apb.apb_read(CD_LINK_STS, status_b);
    $display("RESULT event_sleep_width round=%0d idle_widths A=%0d/%0d B=%0d/%0d lanes=x%0d/x%0d",
             round, status_a[5:4], status_a[7:6], status_b[5:4], status_b[7:6],
             lane_ab.mon.link_width, lane_ba.mon.link_width);
    if (status_a[7:4] != 4'd0 || status_b[7:4] != 4'd0)
      tb_error($sformatf("round %0d: CD_LINK_STS widths A %0d/%0d B %0d/%0d on an idle link", round,
                         status_a[5:4], status_a[7:6], status_b[5:4], status_b[7:6]));
    if (lane_ab.mon.link_width != 16 || lane_ba.mon.link_width != 16)
      tb_error($sformatf("round %0d: lanes at x%0d/x%0d on an idle link", round,
                         lane_ab.mon.link_width, lane_ba.mon.link_width));
    round_traffic(ok);
    if (!ok) return;
  end
  drain_and_check_counters(a, b);
  expect_no_link_down("event_sleep_width");
  if (a.timeouts != 0 || b.timeouts != 0)
    tb_error($sformatf("CD_TIMEOUTS %0d/%0d on A/B on an undamaged link", a.timeouts, b.timeouts));
  $display("RESULT event_sleep_width accepts=%0d narrow_accepts=%0d failed_windows=%0d/%0d retrain_requests=%0d/%0d",
           accepts, narrow_accepts, lane_ab.mon.rx_crc_errors, lane_ba.mon.rx_crc_errors,
           lane_ab.mon.rx_retrain_requests, lane_ba.mon.rx_retrain_requests);
  if (lane_ab.mon.rx_crc_errors != 0 || lane_ba.mon.rx_crc_errors != 0)
    tb_error("windows failed CRC on an undamaged link");
  if (lane_ab.mon.rx_retrain_requests != 0 || lane_ba.mon.rx_retrain_requests != 0)
    tb_error("a receiver asked for a retrain on an undamaged link");
  if (narrow_accepts == 0) tb_error("no SLEEP was accepted while a direction was narrow");
endtask
