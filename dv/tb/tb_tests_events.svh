// Tests of two link events that meet: lane failures, retrains and width changes against SLEEP

localparam int LANE_FAIL_ENTRY = 0;
localparam int LANE_FAIL_INSIDE = 1;
localparam int LANE_FAIL_EXIT = 2;
localparam logic [31:0] WPOL_X4_AT_50 = 32'h0010_3264;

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
// sequence numbers, so the monitors fail a wake that reinitialises the link layers.
task automatic test_event_sleep_lane();
  bit ok;
  bit accepted;
  bit followed;
  int dead[$];
  int accepts = 0;
  logic [31:0] status_a;
  logic [31:0] status_b;
  logic [31:0] lanes;
  link_counters_t a;
  link_counters_t b;
  reset_both();
  clear_standby_enable();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int step = 0; step < 3; step++) begin
    bit initiator_b = step % 2;
    int phase = (seed + step) % 3;
    int expected_code = step == 2 ? 1 : 0;
    string phase_name = phase == LANE_FAIL_ENTRY ? "entry" : phase == LANE_FAIL_INSIDE ? "inside" : "exit";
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

    fork
      qchan_withdraw(initiator_b);
      if (phase == LANE_FAIL_EXIT) begin
        wait_lclk($urandom % 400);
        kill_lane(pick_live_lane(dead, 0), "while the link wakes", dead);
      end
    join
    $display("RESULT event_sleep_lane step=%0d initiator=%s phase=%s accepted=%0d dead_lane=%0d",
             step, initiator_b ? "B" : "A", phase_name, accepted, dead[step]);
    expect_both_active(TRAIN_CYCLES * 3, $sformatf("step %0d after the wake", step), ok);
    if (!ok) return;

    // Traffic finds the dead lane if the wake did not, and the link must end up repaired
    round_traffic(ok);
    if (!ok) return;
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
  $display("RESULT event_sleep_lane accepts=%0d of 3", accepts);
endtask

// RETRAIN is written on the initiator or the partner at an offset from QREQn falling, so the
// retrain meets the handshake at each of its stages. Each seed takes three of six offsets. The
// request must be answered, both dies must agree on the outcome, and the retrain must lose
// nothing.
task automatic test_event_qchan_retrain();
  bit ok;
  bit accepted;
  bit followed;
  bit standby = seed % 2;
  int offsets[6] = '{0, 40, 120, 250, 400, 650};
  int landed_count = 0;
  int accepts = 0;
  int trained_rounds = 0;
  int open_rounds = 0;
  logic [31:0] retrains_a;
  logic [31:0] retrains_b;
  link_counters_t a;
  link_counters_t b;
  reset_both();
  if (!standby) clear_standby_enable();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int round = 0; round < 3; round++) begin
    int pick = ((seed - 1) * 3 + round) % 6;
    bit initiator_b = pick % 2;
    bit writer_b = (pick / 2) % 2;
    int offset = offsets[pick] + $urandom % 24;
    int unsigned trainings = lane_ab.mon.trainings + lane_ba.mon.trainings;
    bit landed = 0;
    bit trained;
    bit committed;
    realtime written_at = 0.0;
    realtime request_start;
    round_traffic(ok);
    if (!ok) return;
    wait_lclk(200 + $urandom % 300);

    fork
      qchan(initiator_b, SLEEP, accepted);
      begin
        wait_request_low(initiator_b);
        wait_aclk(writer_b, offset);
        // A write after the answer would meet SLEEP, which the specification leaves open
        if (handshake_open(initiator_b)) begin
          write_reg(writer_b, CD_LINK_CTRL, RETRAIN);
          written_at = $realtime;
          landed = handshake_open(initiator_b);
        end
      end
    join
    if (landed) landed_count++;

    // A partner that may have sent PWR_ACCEPT before its RETRAIN was committed already, and
    // the specification does not say what a retrain does to that commitment
    request_start = initiator_b ? sb_ba.first_frame(6'h08, die_b.qch.request_time)
                                : sb_ab.first_frame(6'h08, die_a.qch.request_time);
    committed = landed && writer_b != initiator_b && request_start >= 0.0 &&
                written_at >= request_start;
    if (committed) open_rounds++;
    if (accepted) begin
      accepts++;
      expect_power_state(SLEEP, $sformatf("round %0d", round), !committed, followed);
      if (followed) check_quiet_link(1000, $sformatf("round %0d", round));
    end else begin
      expect_both_active(TRAIN_CYCLES * 2, $sformatf("round %0d after the deny", round), ok);
      if (!ok) return;
    end
    trained = lane_ab.mon.trainings + lane_ba.mon.trainings != trainings;
    if (trained) trained_rounds++;
    $display("RESULT event_qchan_retrain round=%0d initiator=%s writer=%s offset=%0d landed=%0d after_pwr_req=%0d accepted=%0d trained=%0d",
             round, initiator_b ? "B" : "A", writer_b ? "B" : "A", offset, landed, committed,
             accepted, trained);

    qchan_withdraw(initiator_b);
    expect_both_active(TRAIN_CYCLES * 2, $sformatf("round %0d after the exit", round), ok);
    if (!ok) return;
  end
  round_traffic(ok);
  if (!ok) return;
  drain_and_check_counters(a, b);
  expect_no_link_down("event_qchan_retrain");
  die_a.apb.apb_read(CD_RETRAINS, retrains_a);
  die_b.apb.apb_read(CD_RETRAINS, retrains_b);
  $display("RESULT event_qchan_retrain standby=%0d landed=%0d after_pwr_req=%0d accepts=%0d trained_rounds=%0d retrains=%0d/%0d",
           standby, landed_count, open_rounds, accepts, trained_rounds, retrains_a, retrains_b);
  if (landed_count < 2) tb_error("fewer than two RETRAIN writes landed inside a handshake");
endtask

// Both directions narrow under light traffic, then a SLEEP request comes while they are narrow.
// The idle time of 2,048 cycles returns each transmitter to x16 with a width LM, and the delay
// before the request places that LM before or inside the handshake. Each seed takes two of four
// rounds. After the wake and another idle time every width must read x16, and no window may
// fail CRC, because nothing is damaged.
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
  for (int pass = 0; pass < 2; pass++) begin
    int round = ((seed - 1) * 2 + pass) % 4;
    bit initiator_b = round % 2;
    logic [31:0] thresholds = round < 2 ? WPOL_X8_ONLY : WPOL_X4_AT_50;
    int width_ab;
    int width_ba;
    int unsigned changes = lane_ab.mon.width_changes + lane_ba.mon.width_changes;
    int packets = 0;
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

    // The width LM of an idle return is a data flit, so a low threshold would narrow the link
    // again in the window after it. The policy is held at x16 for the idle check.
    die_a.apb.apb_write(CD_WPOL_THR, WPOL_NEVER);
    die_b.apb.apb_write(CD_WPOL_THR, WPOL_NEVER);
    wait_lclk(3000);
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
  $display("RESULT event_sleep_width accepts=%0d narrow_accepts=%0d failed_windows=%0d/%0d retrain_requests=%0d/%0d",
           accepts, narrow_accepts, lane_ab.mon.rx_crc_errors, lane_ba.mon.rx_crc_errors,
           lane_ab.mon.rx_retrain_requests, lane_ba.mon.rx_retrain_requests);
  if (lane_ab.mon.rx_crc_errors != 0 || lane_ba.mon.rx_crc_errors != 0)
    tb_error("windows failed CRC on an undamaged link");
  if (lane_ab.mon.rx_retrain_requests != 0 || lane_ba.mon.rx_retrain_requests != 0)
    tb_error("a receiver asked for a retrain on an undamaged link");
  if (narrow_accepts == 0) tb_error("no SLEEP was accepted while a direction was narrow");
endtask
