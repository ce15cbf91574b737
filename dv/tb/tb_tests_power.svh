// Power-state, Q-Channel, reset and wake tests, included in tb_top after tb_tests.svh

localparam int RESET_IN_ACTIVE = 0;
localparam int RESET_IN_TRAINING = 1;
localparam int RESET_IN_SLEEP = 2;
localparam int WAKE_BOUND = 64;
localparam int FIRST_ACCESS_BOUND = 8;

// Lane 0 of a die's transmitter, physical numbering
function automatic int tx_lane_zero(bit on_b);
  return on_b ? lane_ba.mon.logical_to_physical[0] : lane_ab.mon.logical_to_physical[0];
endfunction

function automatic logic [1:0] tx_power_request(bit on_b);
  int physical = tx_lane_zero(on_b);
  return on_b ? b_pwr_req[2*physical+:2] : a_pwr_req[2*physical+:2];
endfunction

task automatic read_reg(input bit on_b, input logic [11:0] address, output logic [31:0] value);
  if (on_b) die_b.apb.apb_read(address, value);
  else die_a.apb.apb_read(address, value);
endtask

task automatic write_reg(input bit on_b, input logic [11:0] address, input logic [31:0] value);
  if (on_b) die_b.apb.apb_write(address, value);
  else die_a.apb.apb_write(address, value);
endtask

// Assert one reset of a die. The bus-functional models of that die share its
// link domain, so they and the reference models forget what the die held.
task automatic assert_reset(input bit on_b, input bit aux_domain);
  if (on_b) begin
    if (aux_domain) arst_n_b = 1'b0;
    else lrst_n_b = 1'b0;
    die_b.axi.reset();
    die_b.mem.reset();
    die_b.stream_src.reset();
    die_b.flit_src.reset();
    axi_ba.local_reset();
    axi_ab.far_reset();
    stream_ba.src_reset();
    flit_ba.src_reset();
    stream_ab.dst_reset();
    flit_ab.dst_reset();
  end else begin
    if (aux_domain) arst_n_a = 1'b0;
    else lrst_n_a = 1'b0;
    die_a.axi.reset();
    die_a.mem.reset();
    die_a.stream_src.reset();
    die_a.flit_src.reset();
    axi_ab.local_reset();
    axi_ba.far_reset();
    stream_ab.src_reset();
    flit_ab.src_reset();
    stream_ba.dst_reset();
    flit_ba.dst_reset();
  end
endtask

task automatic release_reset(input bit on_b, input bit aux_domain);
  if (on_b) begin
    if (aux_domain) arst_n_b = 1'b1;
    else lrst_n_b = 1'b1;
  end else begin
    if (aux_domain) arst_n_a = 1'b1;
    else lrst_n_a = 1'b1;
  end
endtask

function automatic bit read_accepted(bit on_b);
  return on_b ? (die_b.s_axi_arvalid === 1'b1 && die_b.s_axi_arready === 1'b1)
              : (die_a.s_axi_arvalid === 1'b1 && die_a.s_axi_arready === 1'b1);
endfunction

function automatic bit stream_ready(bit on_b);
  return on_b ? die_b.s_axis_tready === 1'b1 : die_a.s_axis_tready === 1'b1;
endfunction

// CD_ERR_STS bits a die must show after the partner's reset
task automatic check_error_bits(input bit on_b, input logic [31:0] required);
  logic [31:0] status;
  read_reg(on_b, CD_ERR_STS, status);
  if ((status & required) != required)
    tb_error($sformatf(
             "die %s CD_ERR_STS %h lacks bits %h", on_b ? "B" : "A", status, required & ~status));
endtask

// Reset one domain of one die alone: in mid-traffic, during training or in SLEEP
task automatic test_reset_one(input bit on_b, input bit aux_domain, input int phase);
  bit ok;
  bit accepted;
  bit watching;
  bit stream_taken;
  logic [31:0] value;
  string die = on_b ? "B" : "A";
  int unsigned reads_before;
  int unsigned errors_before;
  int unsigned beats_before;
  int accept_delay;
  int waited;
  longint unsigned released;
  bit partner_b = !on_b;

  reset_both();
  if (phase == RESET_IN_TRAINING) begin
    set_loss(1);
    die_a.apb.apb_write(CD_LINK_CFG, WIDTH_X16 | SPARE_EN | fec_config(0));
    die_b.apb.apb_write(CD_LINK_CFG, WIDTH_X16 | SPARE_EN | AUTO_TRAIN | fec_config(1));
    die_a.apb.apb_write(CD_LINK_CTRL, TRAIN);

    // Work offered while the link trains is answered with SLVERR or waits
    start_mixed_traffic(8, 2, 2);
    wait_lclk(3000 + $urandom % 6000);
    read_reg(0, CD_LINK_STS, value);
    tb_note($sformatf("die A CD_LINK_STS %h when the reset falls", value));
  end else begin
    bring_up(WIDTH_X16 | SPARE_EN, ok);
    if (!ok) return;
    start_mixed_traffic(60, 6, 8);
    wait_lclk(1200);
    if (phase == RESET_IN_SLEEP) begin
      drain(DRAIN_CYCLES, ok);
      if (!ok) return;
      wait_lclk(500);
      die_a.qchan_request(SLEEP, 20000, accepted);
      if (!accepted) begin
        tb_error("SLEEP request on a quiet link was denied");
        return;
      end
      read_reg(0, CD_LINK_STS, value);
      if (value[9:8] !== CD_PST_SLEEP)
        tb_error($sformatf("die A CD_LINK_STS %h: not in SLEEP after the accept", value));
      start_mixed_traffic(4, 1, 1);
      wait_lclk(300);
    end
    set_loss(1);
  end

  // A packet from the reset die is open at the partner's m_axis when the reset falls
  if (phase == RESET_IN_ACTIVE) begin
    int waited = 0;
    int unsigned beats_start = partner_b ? stream_ab.beats_checked : stream_ba.beats_checked;
    // The source sends slowly, so the packet is still open at both ends when the reset falls.
    // At full rate the whole packet can reach the partner's receive buffer first, and the
    // partner then delivers it whole.
    if (partner_b) begin
      die_b.stream_sink.tready_pct = 25;
      die_a.stream_src.valid_gap_pct = 90;
      die_a.stream_src.stream_send(8'd9, 8'd9, 8'd0, 4096);
    end else begin
      die_a.stream_sink.tready_pct = 25;
      die_b.stream_src.valid_gap_pct = 90;
      die_b.stream_src.stream_send(8'd9, 8'd9, 8'd0, 4096);
    end
    // Other traffic also moves beats_checked, so wait for the packet itself to be open
    while (((partner_b ? stream_ab.beats_checked : stream_ba.beats_checked) < beats_start + 4 ||
            !(partner_b ? stream_ab.dst_open[9] : stream_ba.dst_open[9]) ||
            !(partner_b ? stream_ab.src_open[9] : stream_ba.src_open[9])) && waited < 20000) begin
      wait_lclk(1);
      waited++;
    end
  end

  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  if (on_b) lane_ba.mon.allow_cut = 1;
  else lane_ab.mon.allow_cut = 1;
  #0.7;
  assert_reset(on_b, aux_domain);
  tb_note($sformatf("die %s %s reset asserted", die, aux_domain ? "auxiliary" : "link"));
  die_a.stream_src.valid_gap_pct = 0;
  die_b.stream_src.valid_gap_pct = 0;
  wait_lclk(64);

  // A read and a one-beat packet wait at the ports as the reset ends
  reads_before = on_b ? die_b.axi.reads_done : die_a.axi.reads_done;
  errors_before = on_b ? die_b.axi.r_errors : die_a.axi.r_errors;
  beats_before = on_b ? die_b.stream_src.beats_sent : die_a.stream_src.beats_sent;
  if (on_b) begin
    die_b.axi.axi_read(8'd99, REGION_BASIC, 0, 6, BURST_INCR);
    die_b.stream_src.stream_send(8'd6, 8'd6, 8'd6, 64);
  end else begin
    die_a.axi.axi_read(8'd99, REGION_BASIC, 0, 6, BURST_INCR);
    die_a.stream_src.stream_send(8'd6, 8'd6, 8'd6, 64);
  end
  wait_lclk(8);

  accept_delay = -1;
  released = 0;
  watching = 1;
  stream_taken = 0;
  fork
    begin
      if (on_b) @(posedge aclk_b);
      else @(posedge aclk_a);
      #0.3;
      release_reset(on_b, aux_domain);
      released = lclk_cycle;
    end
    begin
      // APB in the first aclk cycle after release
      if (on_b) repeat (2) @(posedge aclk_b);
      else repeat (2) @(posedge aclk_a);
      read_reg(on_b, CD_ID, value);
      if (value !== CD_ID_VALUE)
        tb_error($sformatf("die %s CD_ID reads %h right after the reset", die, value));
      read_reg(on_b, CD_LINK_CFG, value);
      if (aux_domain && value !== CD_LINK_CFG_RST)
        tb_error($sformatf(
                 "die %s CD_LINK_CFG reads %h after the auxiliary reset, expected %h",
                 die,
                 value,
                 CD_LINK_CFG_RST
                 ));
      if (!aux_domain &&
          value !== (WIDTH_X16 | SPARE_EN | (on_b ? AUTO_TRAIN : 32'h0) | fec_config(on_b)))
        tb_error($sformatf("die %s CD_LINK_CFG lost its value %h in a link reset", die, value));
    end
    begin
      // The read is taken in the first cycles and answered with SLVERR
      wait (released != 0);
      while (accept_delay < 0 && lclk_cycle < released + 2000) begin
        @(posedge lclk);
        if (read_accepted(on_b)) accept_delay = int'(lclk_cycle - released);
      end
    end
  join

  // Stream input stays closed on the reset die until the link is ACTIVE again
  fork
    while (watching) begin
      @(posedge lclk);
      if (stream_ready(on_b)) stream_taken = 1;
    end
  join_none

  $display("RESULT reset die=%s domain=%s phase=%0d first_ar_accept_cycles=%0d", die,
           aux_domain ? "aux" : "link", phase, accept_delay);
  if (accept_delay < 0) tb_error("read waiting across the reset was never accepted");
  else if (accept_delay > FIRST_ACCESS_BOUND)
    tb_error($sformatf("read waiting across the reset was accepted %0d cycles after release",
                       accept_delay));
  waited = 0;
  while ((on_b ? die_b.axi.reads_done : die_a.axi.reads_done) == reads_before && waited < 2000) begin
    wait_lclk(1);
    waited++;
  end
  if ((on_b ? die_b.axi.reads_done : die_a.axi.reads_done) == reads_before)
    tb_error("read accepted after the reset was never answered");
  else if ((on_b ? die_b.axi.r_errors : die_a.axi.r_errors) == errors_before)
    tb_error("read accepted while the link was DOWN was not answered with SLVERR");

  // Partner goes DOWN on the LINK_DOWN frame and completes what it had outstanding. TRAIN is
  // written only after that, because a TRAIN that meets the frame in flight is overtaken by it.
  // A partner whose own TRAIN still waits for an answer trains again at once instead
  // (Training), so in a reset during training it need not be seen in DOWN
  waited = 0;
  do begin
    read_reg(partner_b, CD_LINK_STS, value);
    waited++;
  end while (value[3:1] != CD_LST_DOWN &&
             !(phase == RESET_IN_TRAINING && value[3:1] != CD_LST_ACTIVE) && waited < 1000);
  if (value[3:1] != CD_LST_DOWN && !(phase == RESET_IN_TRAINING && value[3:1] != CD_LST_ACTIVE))
    tb_error($sformatf("partner of die %s not DOWN after the reset (CD_LINK_STS %h)", die, value));
  if (partner_b) die_b.axi.wait_idle(20000, ok);
  else die_a.axi.wait_idle(20000, ok);
  if (!ok) begin
    read_reg(partner_b, CD_LINK_STS, value);
    tb_error($sformatf("partner AXI transactions not completed after the link loss (CD_LINK_STS %h)",
                       value));
  end

  die_a.stream_sink.tready_pct = 100;
  die_b.stream_sink.tready_pct = 100;
  if (phase == RESET_IN_ACTIVE && (partner_b ? stream_ab.packets_cut : stream_ba.packets_cut) == 0)
    tb_error("the packet open at the partner's m_axis was not closed with a TKEEP-zero TLAST beat");
  if (phase == RESET_IN_ACTIVE) begin
    logic [31:0] status;
    logic [31:0] required = 32'h0;
    // A partner that left ACTIVE for a retrain before the LINK_DOWN frame came need not log it
    read_reg(partner_b, CD_ERR_STS, status);
    if (!status[CD_ERR_RETRAIN_BIT]) required |= 32'h1 << CD_ERR_LINK_DOWN_BIT;
    if ((partner_b ? stream_ab.packets_cut : stream_ba.packets_cut) > 0)
      required |= 32'h1 << CD_ERR_CUT_PKT_BIT;
    if ((partner_b ? axi_ba.slverr_writes + axi_ba.slverr_reads
                   : axi_ab.slverr_writes + axi_ab.slverr_reads) > 0)
      required |= 32'h1 << CD_ERR_SLVERR_BIT;
    check_error_bits(partner_b, required);
    if (!aux_domain) check_error_bits(on_b, 32'h1 << CD_ERR_LINK_DOWN_BIT);
  end
  $display("RESULT reset cut_packets=%0d/%0d slverr_a=%0d/%0d slverr_b=%0d/%0d",
           stream_ab.packets_cut, stream_ba.packets_cut, axi_ab.slverr_writes,
           axi_ab.slverr_reads, axi_ba.slverr_writes, axi_ba.slverr_reads);

  if (phase == RESET_IN_SLEEP) die_a.qch.withdraw(20000);
  watching = 0;
  if (stream_taken || (on_b ? die_b.stream_src.beats_sent : die_a.stream_src.beats_sent) !=
      beats_before)
    tb_error($sformatf("die %s s_axis_tready rose while its link was DOWN", die));

  // Train again, let the loss window close, then new traffic must all arrive
  lane_ab.mon.allow_cut = 0;
  lane_ba.mon.allow_cut = 0;
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  waited = 0;
  while (!sources_idle() && waited < 40000) begin
    wait_lclk(16);
    waited += 16;
  end
  wait_lclk(3000);
  set_loss(0);
  tb_note($sformatf(
          "loss window over: %0d/%0d stream beats and %0d/%0d raw flits lost",
          stream_ab.beats_lost,
          stream_ba.beats_lost,
          flit_ab.flits_dropped,
          flit_ba.flits_dropped
          ));
  start_mixed_traffic(40, 4, 4);
endtask

// Transmitter fully in STANDBY: P1 requested and reached
function automatic bit in_standby(bit on_b);
  return tx_power_state(on_b) == 1 && tx_power_request(on_b) == 2'd1;
endfunction

task automatic wait_standby(input bit on_b, input int max_cycles, output bit ok);
  int waited = 0;
  while (!in_standby(on_b) && waited < max_cycles) begin
    wait_lclk(1);
    waited++;
  end
  ok = in_standby(on_b);
endtask

// Cycles until a die's transmitter requests P0, or -1
task automatic cycles_to_wake(input bit on_b, input int max_cycles, output int cycles);
  cycles = -1;
  for (int n = 0; n < max_cycles; n++) begin
    if (tx_power_request(on_b) == 2'd0) begin
      cycles = n;
      return;
    end
    wait_lclk(1);
  end
endtask

// Received events at die A while its transmitter is in STANDBY, from the B->A lane monitor
localparam int CAUSE_DATA = 0;
localparam int CAUSE_DUPLICATE = 1;
localparam int CAUSE_NAK = 2;
int wake_checked[3] = '{0, 0, 0};
int wake_worst[3] = '{-1, -1, -1};
bit wake_watch = 0;

task automatic watch_received_wakes();
  int unsigned data_seen = lane_ba.mon.data_flits;
  int unsigned replayed_seen = lane_ba.mon.replayed_flits;
  int unsigned naks_seen = lane_ba.mon.naks;
  longint unsigned arrival[$];
  int cause[$];
  while (wake_watch) begin
    @(posedge lclk);
    // The monitor completes a flit on its last beat, which reaches A's pins one delay later
    if (lane_ba.mon.data_flits != data_seen) begin
      arrival.push_back(lclk_cycle + longint'(lane_delay));
      cause.push_back(lane_ba.mon.replayed_flits != replayed_seen ? CAUSE_DUPLICATE : CAUSE_DATA);
    end
    if (lane_ba.mon.naks != naks_seen) begin
      arrival.push_back(lclk_cycle + longint'(lane_delay));
      cause.push_back(CAUSE_NAK);
    end
    data_seen = lane_ba.mon.data_flits;
    replayed_seen = lane_ba.mon.replayed_flits;
    naks_seen = lane_ba.mon.naks;
    while (arrival.size() > 0 && arrival[0] <= lclk_cycle) begin
      int kind = cause.pop_front();
      void'(arrival.pop_front());
      if (kind != CAUSE_DATA && !in_standby(0))
        tb_note($sformatf("received %s at die A with its transmitter at P%0d, requesting P%0d",
                          kind == CAUSE_NAK ? "NAK" : "duplicate", tx_power_state(0),
                          tx_power_request(0)));
      if (in_standby(0))
        fork
          begin
            int cycles;
            cycles_to_wake(0, WAKE_BOUND + 1, cycles);
            wake_checked[kind]++;
            if (cycles > wake_worst[kind]) wake_worst[kind] = cycles;
            if (cycles < 0)
              tb_error($sformatf(
                       "die A transmitter stayed in STANDBY after a received %s",
                       kind == CAUSE_NAK ? "NAK" : kind == CAUSE_DUPLICATE ? "duplicate" : "data flit"
                       ));
          end
        join_none
    end
  end
endtask

// Each wake cause at the top level, and no wake for a received SYNC alone
task automatic test_wake_causes();
  bit ok;
  int cycles;
  int local_worst = -1;
  int credit_worst = -1;
  logic [31:0] power;
  int rounds = 8;
  void'($value$plusargs("ROUNDS=%d", rounds));
  reset_both();

  // B's replay timer is short, so its replays reach A after A has gone back to STANDBY
  die_b.apb.apb_read(CD_RTX_CFG, power);
  power[15:0] = 16'd56;
  die_b.apb.apb_write(CD_RTX_CFG, power);
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[31:16] = 16'd1;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  wake_watch = 1;
  fork
    watch_received_wakes();
  join_none

  for (int round = 0; round < rounds; round++) begin
    // Local work
    wait_standby(0, 4000, ok);
    if (!ok) begin
      tb_error("die A never reached STANDBY");
      break;
    end
    die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 64);
    cycles_to_wake(0, WAKE_BOUND + 1, cycles);
    if (cycles < 0) tb_error("die A stayed in STANDBY with a packet to send");
    if (cycles > local_worst) local_worst = cycles;

    // Data from B makes an ACK owed; the ACK flit is damaged on some rounds so B answers with a NAK
    wait_standby(0, 4000, ok);
    wait_standby(1, 4000, ok);
    if (round % 2) lane_ab.mon.corrupt_kind = 2;
    die_b.stream_src.stream_send(8'd2, 8'd1, 8'd0, 64 + 64 * (round % 3));
    wait_lclk(600);
    lane_ab.mon.corrupt_kind = 0;
  end

  // Credits owed by B once its sink drains, with A idle: A must not wake for B's SYNC
  die_b.stream_sink.hold = 1;
  die_a.stream_src.stream_send(8'd3, 8'd1, 8'd0, 1024);
  while (!die_a.stream_src.idle()) wait_lclk(1);
  wait_standby(0, 4000, ok);
  wait_standby(1, 4000, ok);
  if (!ok) tb_error("die B never reached STANDBY with its sink held");
  begin
    int unsigned syncs_before = lane_ba.mon.syncs;
    int unsigned data_before = lane_ba.mon.data_flits;
    die_b.stream_sink.hold = 0;
    cycles_to_wake(1, 2000, credit_worst);
    if (credit_worst < 0) tb_error("die B stayed in STANDBY with credits owed");
    for (int n = 0; n < 2000; n++) begin
      wait_lclk(1);
      if (tx_power_request(0) == 2'd0) begin
        tb_error($sformatf(
                 "die A woke %0d cycles after die B with only SYNC and control flits received", n));
        break;
      end
    end
    if (lane_ba.mon.syncs == syncs_before)
      tb_error("die B woke without sending SYNC, so the SYNC case was not exercised");
    if (lane_ba.mon.data_flits != data_before)
      tb_error("die B sent data flits in the SYNC case");
  end

  // A duplicate sent while A sleeps: B stays awake and idle, and the lane model repeats its last
  // data flit in B's idle beats, which no replay timer could time as exactly
  die_b.apb.apb_read(CD_PWR_CFG, power);
  power[31:16] = 16'hFFFF;
  die_b.apb.apb_write(CD_PWR_CFG, power);
  for (int round = 0; round < 2; round++) begin
    int unsigned control_before;
    die_b.stream_src.stream_send(8'd4, 8'd1, 8'd0, 64);
    wait_lclk(400);
    wait_standby(0, 4000, ok);
    if (!ok || in_standby(1)) begin
      tb_error("die A not in STANDBY, or die B not awake, before the repeated flit");
      break;
    end
    control_before = lane_ab.mon.control_flits;
    lane_ba.mon.inject_duplicate = 1;
    wait (!lane_ba.mon.inject_duplicate);
    wait_lclk(lane_delay + 4);
    if (in_standby(0)) begin
      cycles_to_wake(0, WAKE_BOUND + 1, cycles);
      wake_checked[CAUSE_DUPLICATE]++;
      if (cycles > wake_worst[CAUSE_DUPLICATE]) wake_worst[CAUSE_DUPLICATE] = cycles;
      if (cycles < 0) tb_error("die A transmitter stayed in STANDBY after a received duplicate");
    end
    wait_lclk(400);
    if (lane_ab.mon.control_flits == control_before)
      tb_error("die A sent no control flit after the repeated data flit");
  end
  power[31:16] = 16'h0010;
  die_b.apb.apb_write(CD_PWR_CFG, power);

  wake_watch = 0;
  wait_lclk(WAKE_BOUND + 8);
  $display("RESULT wake_causes local_work=%0d owed_credits=%0d received_data=%0d/%0d duplicate=%0d/%0d nak=%0d/%0d bound=%0d",
           local_worst, credit_worst, wake_worst[CAUSE_DATA], wake_checked[CAUSE_DATA],
           wake_worst[CAUSE_DUPLICATE], wake_checked[CAUSE_DUPLICATE], wake_worst[CAUSE_NAK],
           wake_checked[CAUSE_NAK], WAKE_BOUND);
  if (local_worst > WAKE_BOUND || credit_worst > WAKE_BOUND)
    tb_error("a wake request came later than the bound");
  for (int kind = 0; kind < 3; kind++)
    if (wake_checked[kind] == 0)
      tb_error($sformatf("wake cause %0d never met die A in STANDBY", kind));
endtask

// Per-state cycles and entries of both transmitters, from lane 0's acknowledge
longint unsigned state_cycles[2][4];
int unsigned state_entries[2][4];
bit state_count = 0;

task automatic count_states();
  int previous[2] = '{-1, -1};
  for (int d = 0; d < 2; d++)
    for (int s = 0; s < 4; s++) begin
      state_cycles[d][s]  = 0;
      state_entries[d][s] = 0;
    end
  while (state_count) begin
    @(posedge lclk);
    for (int d = 0; d < 2; d++) begin
      int state = tx_power_state(d);
      state_cycles[d][state]++;
      if (state != previous[d]) state_entries[d][state]++;
      previous[d] = state;
    end
  end
endtask

task automatic print_states(input string test);
  for (int d = 0; d < 2; d++)
    $display("RESULT %s die=%s cycles active=%0d standby=%0d sleep=%0d off=%0d entries=%0d/%0d/%0d/%0d",
             test, d ? "B" : "A", state_cycles[d][0], state_cycles[d][1], state_cycles[d][2],
             state_cycles[d][3], state_entries[d][0], state_entries[d][1], state_entries[d][2],
             state_entries[d][3]);
endtask

// Every lane of both dies requests the state, and OFF drops the power switch
task automatic check_low_power(input logic [1:0] state, input string when);
  for (int l = 0; l < 18; l++) begin
    if (a_pwr_req[2*l+:2] !== state || b_pwr_req[2*l+:2] !== state) begin
      tb_error($sformatf("%s: lane %0d requests P%0d/P%0d, expected P%0d", when, l,
                         a_pwr_req[2*l+:2], b_pwr_req[2*l+:2], state));
      break;
    end
  end
  if (state == OFF && (die_a.link_pwr_en !== 1'b0 || die_b.link_pwr_en !== 1'b0))
    tb_error($sformatf("%s: link_pwr_en %b/%b in OFF", when, die_a.link_pwr_en, die_b.link_pwr_en));
  if (state == SLEEP && (die_a.link_pwr_en !== 1'b1 || die_b.link_pwr_en !== 1'b1))
    tb_error($sformatf("%s: link_pwr_en %b/%b in SLEEP", when, die_a.link_pwr_en, die_b.link_pwr_en));
endtask

// No flit, SYNC or port transfer while both dies are in SLEEP or OFF
task automatic check_quiet_link(input int cycles, input string when);
  int unsigned flits = lane_ab.mon.flits + lane_ba.mon.flits;
  int unsigned syncs = lane_ab.mon.syncs + lane_ba.mon.syncs;
  for (int n = 0; n < cycles; n++) begin
    @(posedge lclk);
    if (a_tx_data !== '0 || b_tx_data !== '0) begin
      tb_error($sformatf("%s: transmit lanes not quiet", when));
      break;
    end
  end
  if (lane_ab.mon.flits + lane_ba.mon.flits != flits || lane_ab.mon.syncs + lane_ba.mon.syncs != syncs)
    tb_error($sformatf("%s: flits or SYNC sent", when));
endtask

task automatic qchan(input bit on_b, input logic [1:0] state, output bit accepted);
  if (on_b) die_b.qchan_request(state, 20000, accepted);
  else die_a.qchan_request(state, 20000, accepted);
endtask

task automatic qchan_withdraw(input bit on_b);
  if (on_b) die_b.qch.withdraw(20000);
  else die_a.qch.withdraw(20000);
endtask

function automatic int unsigned qchan_denies();
  return die_a.qch.denies + die_b.qch.denies;
endfunction

// SLEEP or OFF entered and left from each die on a quiet link, traffic checked after each exit.
// With STANDBY off the transmitters are still at P0 when the request comes.
task automatic test_qchan_cycle(input logic [1:0] state, input bit standby = 1);
  bit ok;
  bit accepted;
  logic [31:0] value;
  string test = $sformatf("qchan_%s_%s", state == OFF ? "off" : "sleep", standby ? "both" : "awake");
  int rounds = 4;
  int accepts = 0;
  void'($value$plusargs("ROUNDS=%d", rounds));
  reset_both();
  if (!standby) begin
    read_reg(0, CD_PWR_CFG, value);
    value[2] = 1'b0;
    write_reg(0, CD_PWR_CFG, value);
    write_reg(1, CD_PWR_CFG, value);
  end
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  state_count = 1;
  fork
    count_states();
  join_none
  for (int round = 0; round < rounds; round++) begin
    bit initiator_b = round % 2;
    string who = initiator_b ? "B" : "A";
    start_mixed_traffic(20, 2, 2);
    drain(DRAIN_CYCLES, ok);
    if (!ok) return;
    wait_lclk(200 + $urandom % 400);
    if (state == OFF) begin
      lane_ab.mon.reinit_pending = 1;
      lane_ba.mon.reinit_pending = 1;
    end
    qchan(initiator_b, state, accepted);
    if (!accepted) begin
      tb_error($sformatf("%s request from die %s denied on a quiet link", state == OFF ? "OFF" :
                         "SLEEP", who));
      qchan_withdraw(initiator_b);
      continue;
    end
    accepts++;

    // The initiator is in the state at its accept; the partner follows
    for (int d = 0; d < 2; d++) begin
      longint unsigned start = lclk_cycle;
      do read_reg(d, CD_LINK_STS, value);
      while ((value[9:8] !== state || value[0]) && lclk_cycle - start < 5000);
      if (d == initiator_b && lclk_cycle - start > 100)
        tb_error($sformatf("die %s not in power state %0d at its own accept", who, state));
      $display("RESULT %s round=%0d die=%s in_state_after=%0d", test, round, d ? "B" : "A",
               lclk_cycle - start);
      if (value[9:8] !== state || value[0])
        tb_error($sformatf("die %s CD_LINK_STS %h in round %0d, expected power state %0d",
                           d ? "B" : "A", value, round, state));
    end
    check_low_power(state, $sformatf("round %0d", round));
    check_quiet_link(2000, $sformatf("round %0d", round));
    qchan_withdraw(initiator_b);
    die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES * 2, ok);
    die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES * 2, ok);
    if (!ok) return;
    if (state == OFF && (lane_ab.mon.reinit_pending || lane_ba.mon.reinit_pending))
      tb_error("no fresh training seen on the lanes after OFF");
    lane_ab.mon.reinit_pending = 0;
    lane_ba.mon.reinit_pending = 0;
  end
  start_mixed_traffic(20, 2, 2);
  drain(DRAIN_CYCLES, ok);
  state_count = 0;
  print_states(test);
  $display("RESULT %s accepts=%0d denies=%0d of %0d", test, accepts, qchan_denies(), rounds);
endtask

// Work at the partner while A sleeps raises A's QACTIVE; local work raises it too
task automatic test_qchan_remote_wake();
  bit ok;
  bit accepted;
  int waited;
  int unsigned reads_before;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int round = 0; round < 4; round++) begin
    bit remote = round % 2 == 0;
    wait_lclk(500);
    die_a.qchan_request(SLEEP, 20000, accepted);
    if (!accepted) begin
      tb_error("SLEEP request denied on a quiet link");
      die_a.qch.withdraw(20000);
      continue;
    end
    wait_lclk(200);
    if (die_a.qactive !== 1'b0) tb_error("die A QACTIVE high in SLEEP with no work");

    // A read waits at a closed port and turns into a wake request
    if (remote) begin
      reads_before = die_b.axi.reads_done;
      die_b.axi.axi_read(8'd5, REGION_BASIC + 48'(round * 64), 0, 6, BURST_INCR);
    end else begin
      reads_before = die_a.axi.reads_done;
      die_a.axi.axi_read(8'd5, REGION_BASIC + 48'(round * 64), 0, 6, BURST_INCR);
    end
    waited = 0;
    while (die_a.qactive !== 1'b1 && waited < 20000) begin
      wait_lclk(1);
      waited++;
    end
    $display("RESULT qchan_remote_wake round=%0d %s qactive_after=%0d", round,
             remote ? "remote" : "local", waited);
    if (die_a.qactive !== 1'b1) tb_error("die A QACTIVE did not rise for work while in SLEEP");
    die_a.qch.withdraw(20000);
    die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES * 2, ok);
    if (!ok) return;
    if (remote) die_b.axi.wait_idle(20000, ok);
    else die_a.axi.wait_idle(20000, ok);
    if (!ok) tb_error("the waking read did not complete");
    else if ((remote ? die_b.axi.r_errors : die_a.axi.r_errors) != 0)
      tb_error("the waking read was answered with an error");
  end
endtask

// A request while the partner has work: a packet stuck at B's m_axis is denied, a slow far
// read is waited for and then accepted
task automatic test_qchan_partner_busy();
  bit ok;
  bit accepted;
  int unsigned denies_before;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;

  die_b.stream_sink.hold = 1;
  die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 2048);
  while (!die_a.stream_src.idle()) wait_lclk(1);
  wait_lclk(300);
  die_a.qchan_request(SLEEP, 20000, accepted);
  $display("RESULT qchan_partner_busy stalled_sink accepted=%0d", accepted);
  if (accepted) tb_error("SLEEP accepted while a packet waited at the partner's stalled m_axis");
  die_a.qch.withdraw(20000);
  die_b.stream_sink.hold = 0;
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;

  die_b.mem.read_latency = 2000;
  die_a.axi.axi_read(8'd3, REGION_BASIC, 3, 6, BURST_INCR);
  wait_lclk(200);
  denies_before = qchan_denies();
  die_a.qchan_request(SLEEP, 40000, accepted);
  $display("RESULT qchan_partner_busy slow_read accepted=%0d read_done=%0d", accepted,
           die_a.axi.idle());
  if (!accepted) tb_error("SLEEP denied although the outstanding read finished");
  if (!die_a.axi.idle()) tb_error("SLEEP accepted with a read outstanding");
  die_a.qch.withdraw(20000);
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES * 2, ok);
  die_b.mem.read_latency = 4;
  start_mixed_traffic(10, 2, 2);
endtask

// A request during a replay: the initiator waits for its replay buffer to empty and the quiet
// partner accepts
task automatic test_qchan_replay_accept();
  bit ok;
  bit accepted;
  int waited = 0;
  int accepts = 0;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int round = 0; round < 3; round++) begin
    int unsigned replays_before = lane_ab.mon.replays;
    lane_ab.mon.fer = 5.0e-2;
    for (int n = 0; n < 4; n++) die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 4096);
    waited = 0;
    while (lane_ab.mon.replays == replays_before && waited < 20000) begin
      wait_lclk(1);
      waited++;
    end
    lane_ab.mon.fer = 0.0;
    if (lane_ab.mon.replays == replays_before) begin
      tb_error("no replay to race with");
      return;
    end
    die_a.qchan_request(SLEEP, 40000, accepted);
    if (accepted) accepts++;
    else tb_error($sformatf("SLEEP request during a replay denied in round %0d", round));
    die_a.qch.withdraw(20000);
    die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES * 2, ok);
    if (!ok) return;
    drain(DRAIN_CYCLES, ok);
    if (!ok) return;
  end
  $display("RESULT qchan_replay_accept accepts=%0d of 3", accepts);
endtask

// Configure both dies to follow a partner's training, train from A and wait for ACTIVE
task automatic bring_up_both_auto(output bit ok);
  bit ok_b;
  die_a.apb.apb_write(CD_LINK_CFG, WIDTH_X16 | SPARE_EN | AUTO_TRAIN | fec_config(0));
  die_b.apb.apb_write(CD_LINK_CFG, WIDTH_X16 | SPARE_EN | AUTO_TRAIN | fec_config(1));
  die_a.apb.apb_write(CD_LINK_CTRL, TRAIN);
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok_b);
  ok &= ok_b;
endtask

// Sideband frame opcodes and timing (Sideband)
localparam logic [5:0] SB_LINK_DOWN = 6'h07;
localparam logic [5:0] SB_PWR_REQ = 6'h08;
localparam logic [5:0] SB_PWR_DENY = 6'h0A;
localparam real ACLK_NS = 10.0;
localparam real FRAME_NS = 63 * 4 * ACLK_NS;

// TRAIN written on one die while the partner's LINK_DOWN frame is on the sideband. The partner
// takes a link-domain reset, and TRAIN lands at an offset from the end of the frame, in aclk
// cycles: before it (the link is still ACTIVE, so a retrain starts) or after it.
task automatic test_train_linkdown_race();
  int offsets[12] = '{-200, -150, -100, -60, -24, -6, 0, 4, 12, 40, 120, 400};
  int early = 0;
  int late = 0;
  int rounds_active = 0;
  bit ok;
  watchdog_cycles = 1500000;
  reset_both();
  bring_up_both_auto(ok);
  if (!ok) return;

  foreach (offsets[round]) begin
    bit reset_b = round % 2;
    bit train_b = !reset_b;
    string who = reset_b ? "B" : "A";
    int unsigned seen;
    realtime frame_end;
    realtime written;
    real offset;
    longint unsigned start;
    bit active;

    // Traffic both ways, in flight when the reset falls. The reset die's memory is slow, so the
    // partner has reads outstanding at the loss.
    if (reset_b) die_b.mem.read_latency = 3000;
    else die_a.mem.read_latency = 3000;
    start_mixed_traffic(24, 2, 2);
    wait_lclk(1200 + $urandom % 400);

    set_loss(1);
    lane_ab.mon.reinit_pending = 1;
    lane_ba.mon.reinit_pending = 1;
    if (reset_b) lane_ba.mon.allow_cut = 1;
    else lane_ab.mon.allow_cut = 1;
    seen = reset_b ? sb_ba.opcodes_seen : sb_ab.opcodes_seen;
    #0.7;
    assert_reset(reset_b, 0);
    wait_lclk(64);
    if (reset_b) @(posedge aclk_b);
    else @(posedge aclk_a);
    #0.3;
    release_reset(reset_b, 0);

    // The LINK_DOWN frame is known by its opcode, six bits after it starts
    start = lclk_cycle;
    while (lclk_cycle - start < 20000) begin
      wait_lclk(1);
      if ((reset_b ? sb_ba.opcodes_seen : sb_ab.opcodes_seen) != seen) begin
        seen = reset_b ? sb_ba.opcodes_seen : sb_ab.opcodes_seen;
        if ((reset_b ? sb_ba.opcode_now : sb_ab.opcode_now) == SB_LINK_DOWN) break;
      end
    end
    if ((reset_b ? sb_ba.opcode_now : sb_ab.opcode_now) != SB_LINK_DOWN) begin
      tb_error($sformatf("round %0d: no LINK_DOWN frame from die %s after its link reset", round,
                         who));
      return;
    end
    frame_end = (reset_b ? sb_ba.frame_start : sb_ab.frame_start) + FRAME_NS;
    while ($realtime < frame_end + offsets[round] * ACLK_NS) wait_lclk(1);
    write_reg(train_b, CD_LINK_CTRL, TRAIN);
    written = $realtime;
    offset = (written - frame_end) / ACLK_NS;
    if (offset < 0.0) early++;
    else late++;

    // Both dies ACTIVE again without another TRAIN
    start = lclk_cycle;
    die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, 3 * TRAIN_CYCLES, active);
    if (active) die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, active);
    $display("RESULT train_linkdown_race round=%0d reset=%s train=%s offset_aclk=%0.1f active=%0d after_cycles=%0d",
             round, who, train_b ? "B" : "A", offset, active, lclk_cycle - start);
    if (!active) begin
      tb_error($sformatf("round %0d: link not ACTIVE after TRAIN on die %s %0.1f aclk cycles from the end of die %s's LINK_DOWN frame",
                         round, train_b ? "B" : "A", offset, who));
      return;
    end
    rounds_active++;

    // Whatever the partner had outstanding is answered, then the loss window closes
    die_a.mem.read_latency = 4;
    die_b.mem.read_latency = 4;
    if (train_b) die_b.axi.wait_idle(20000, ok);
    else die_a.axi.wait_idle(20000, ok);
    if (!ok) tb_error($sformatf("round %0d: die %s transactions not completed", round,
                                train_b ? "B" : "A"));
    lane_ab.mon.allow_cut = 0;
    lane_ba.mon.allow_cut = 0;
    drain(DRAIN_CYCLES, ok);
    if (!ok) return;
    wait_lclk(3000);
    set_loss(0);

    // Traffic after must all arrive
    start_mixed_traffic(24, 2, 2);
    drain(DRAIN_CYCLES, ok);
    if (!ok) return;
  end
  $display("RESULT train_linkdown_race rounds=%0d before_frame_end=%0d after=%0d active=%0d slverr_a=%0d/%0d slverr_b=%0d/%0d",
           $size(offsets), early, late, rounds_active, axi_ab.slverr_writes, axi_ab.slverr_reads,
           axi_ba.slverr_writes, axi_ba.slverr_reads);
  if (early < 5 || late < 5)
    tb_error($sformatf("TRAIN landed %0d times before and %0d after the frame's end, 5 each needed",
                       early, late));
  if (axi_ab.slverr_reads == 0 || axi_ba.slverr_reads == 0)
    tb_error("no read was outstanding at a link loss in one direction");
endtask

// Q-Channel request queued behind other sideband frames. B holds a packet at its m_axis and has
// the largest QACCEPT, so it waits a quarter of that (16,383 cycles) before it would deny, and A
// denies on its own answer timer, which runs from the start of PWR_REQ on the sideband.
task automatic test_qchan_deny_queued();
  localparam int QACCEPT_A = 2000;
  int delays[7] = '{-1, 0, 40, 120, 200, 300, 450};
  real worst = 1.0e9;
  real most_queued = 0.0;
  real baseline_queue = 0.0;
  int denies = 0;
  bit ok;
  logic [31:0] timers;
  watchdog_cycles = 1500000;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  die_a.apb.apb_read(CD_PWR_TMR, timers);
  die_a.apb.apb_write(CD_PWR_TMR, {timers[31:16], 16'(QACCEPT_A)});
  die_b.apb.apb_write(CD_PWR_TMR, {timers[31:16], 16'hFFFF});
  die_a.apb.apb_read(CD_PWR_CFG, timers);
  timers[1:0] = SLEEP;
  die_a.apb.apb_write(CD_PWR_CFG, timers);

  die_b.stream_sink.hold = 1;
  die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 1024);
  while (!die_a.stream_src.idle()) wait_lclk(1);
  wait_lclk(500);

  // Round 0 has no other frame; the others start remote accesses both ways first
  foreach (delays[round]) begin
    bit accepted;
    realtime request;
    realtime frame;
    realtime answer;
    real queue;
    real answered;
    fork
      begin
        if (delays[round] >= 0)
          for (int n = 0; n < 3; n++) begin
            logic [31:0] value;
            bit error;
            remote_access(0, CD_ID, 0, 0, value, error);
            if (error || value !== CD_ID_VALUE) tb_error("remote read of B's CD_ID failed");
          end
      end
      begin
        if (delays[round] >= 0)
          for (int n = 0; n < 3; n++) begin
            logic [31:0] value;
            bit error;
            remote_access(1, CD_ID, 0, 0, value, error);
            if (error || value !== CD_ID_VALUE) tb_error("remote read of A's CD_ID failed");
          end
      end
      begin
        repeat (delays[round] > 0 ? delays[round] : 0) @(posedge aclk_a);
        die_a.qch.request(4 * QACCEPT_A, accepted);
      end
    join
    request = die_a.qch.request_time;
    frame = sb_ab.first_frame(SB_PWR_REQ, request);
    answer = accepted ? die_a.qch.accept_time : die_a.qch.deny_time;
    if (accepted) tb_error($sformatf("round %0d: SLEEP accepted with a packet held at B", round));
    else if (frame < 0.0) tb_error($sformatf("round %0d: no PWR_REQ frame seen from A", round));
    else if (sb_ba.first_frame(SB_PWR_DENY, frame) >= 0.0 &&
             sb_ba.first_frame(SB_PWR_DENY, frame) < answer)
      tb_error($sformatf("round %0d: B sent PWR_DENY, so the answer timer was not measured",
                         round));
    else begin
      queue = (frame - request) / ACLK_NS;
      answered = (answer - frame) / ACLK_NS;
      denies++;
      if (round == 0) baseline_queue = queue;
      if (queue > most_queued) most_queued = queue;
      if (answered < worst) worst = answered;
      $display("RESULT qchan_deny_queued round=%0d delay=%0d queued_aclk=%0.1f deny_after_frame_start_aclk=%0.1f qaccept=%0d",
               round, delays[round], queue, answered, QACCEPT_A);
      if (answered < real'(QACCEPT_A) - 2.0)
        tb_error($sformatf("round %0d: deny %0.1f aclk cycles after PWR_REQ began on the sideband, %0.1f early against QACCEPT %0d (request queued %0.1f cycles)",
                           round, answered, real'(QACCEPT_A) - answered, QACCEPT_A, queue));
    end
    die_a.qch.withdraw(20000);
    die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
    wait_lclk(2000);
  end
  $display("RESULT qchan_deny_queued denies=%0d earliest_deny_aclk=%0.1f qaccept=%0d most_queued_aclk=%0.1f unqueued_aclk=%0.1f",
           denies, worst, QACCEPT_A, most_queued, baseline_queue);
  if (most_queued < baseline_queue + 100.0)
    tb_error("no request waited behind another sideband frame");
  die_b.stream_sink.hold = 0;
endtask

// Q-Channel requests at A while B's auxiliary domain is held in reset. Nothing reaches B, so A
// must deny QACCEPT cycles after PWR_REQ begins on the wire, or four times QACCEPT after the
// request when an unacknowledged frame keeps PWR_REQ off the wire. The slack covers A's own
// drain check and the crossings around it, which the specification leaves unnumbered.
localparam int PARTNER_HOLD_SLACK = 64;
localparam logic [31:0] ERR_SB = 32'h1 << CD_ERR_SB_BIT;
localparam logic [31:0] ERR_LINK_DOWN = 32'h1 << CD_ERR_LINK_DOWN_BIT;

// Frames sent by A, with their payload, logged at A's own sideband clock edges. A frame equal
// to A's previous frame other than ACK is a resend, because new frames alternate the sequence bit.
realtime partner_frame_start[$];
logic [63:0] partner_frame[$];
bit partner_frame_resent[$];
bit partner_frame_watch = 0;
bit partner_hold = 0;
int partner_mapped[16];

task automatic watch_partner_frames();
  realtime last_rise = -1.0e9;
  realtime start = 0.0;
  logic [63:0] bits = '0;
  logic [63:0] last_sent = '0;
  int count = 0;
  while (partner_frame_watch) begin
    @(posedge a_sb_clk);
    if ($realtime - last_rise > 200.0) count = 0;
    last_rise = $realtime;
    if (count == 0) start = $realtime;
    bits = {bits[62:0], a_sb_data};
    count++;
    if (count == 64) begin
      partner_frame_start.push_back(start);
      partner_frame.push_back(bits);
      partner_frame_resent.push_back(bits[63:58] != 6'h02 && bits == last_sent);
      if (bits[63:58] != 6'h02) last_sent = bits;
      count = 0;
    end
  end
endtask

// While B is in reset A never accepts and never starts into SLEEP or OFF
task automatic watch_partner_hold();
  bit reported = 0;
  while (partner_hold) begin
    @(posedge aclk_a);
    if (!partner_hold || reported) continue;
    if (die_a.qacceptn !== 1'b1) begin
      tb_error("die A QACCEPTn asserted while its partner's auxiliary domain is in reset");
      reported = 1;
    end else if (die_a.link_pwr_en !== 1'b1) begin
      tb_error("die A link_pwr_en low while its partner's auxiliary domain is in reset");
      reported = 1;
    end else begin
      for (int l = 0; l < 16 && !reported; l++) begin
        logic [1:0] lane_request = a_pwr_req[2*partner_mapped[l]+:2];
        if ($isunknown(lane_request) || lane_request > 2'd1) begin
          tb_error($sformatf("die A lane %0d requests P%0d while its partner is in reset",
                             partner_mapped[l], lane_request));
          reported = 1;
        end
      end
    end
  end
endtask

// One request at A; held is set when PWR_REQ for it never began on the wire before the deny
task automatic partner_reset_request(input int round, input logic [1:0] state, input int qaccept,
                                     output bit held, output bit answered);
  logic [31:0] value;
  bit accepted;
  realtime request;
  realtime deny;
  realtime start = -1.0;
  real started_after = -1.0;
  real deny_after;
  real earliest;
  real latest;
  string name = state == OFF ? "OFF" : "SLEEP";
  held = 0;

  read_reg(0, CD_PWR_CFG, value);
  value[1:0] = state;
  write_reg(0, CD_PWR_CFG, value);
  die_a.qch.request(6 * qaccept, accepted);
  answered = accepted || die_a.qdeny === 1'b1;
  if (accepted) tb_error($sformatf("round %0d: %s accepted with the partner's auxiliary domain in reset",
                                   round, name));
  if (!answered) begin
    tb_error($sformatf("round %0d: %s request unanswered after %0d aclk cycles, a deny was due by %0d (4 x QACCEPT %0d and the slack)",
                       round, name, 6 * qaccept, 4 * qaccept + PARTNER_HOLD_SLACK, qaccept));
    return;
  end
  request = die_a.qch.request_time;
  deny = die_a.qch.deny_time;
  die_a.qch.withdraw(20000);
  if (accepted) return;

  // A frame is logged at its last bit, so one begun just before the deny needs time to finish
  repeat (300) @(posedge aclk_a);
  foreach (partner_frame[i])
    if (start < 0.0 && partner_frame[i][63:58] == SB_PWR_REQ && partner_frame[i][9:8] == state &&
        !partner_frame_resent[i] && partner_frame_start[i] >= request && partner_frame_start[i] < deny)
      start = partner_frame_start[i];
  held = start < 0.0;
  deny_after = (deny - request) / ACLK_NS;
  if (held) begin
    earliest = 4.0 * real'(qaccept) - 2.0;
    latest = 4.0 * real'(qaccept) + real'(PARTNER_HOLD_SLACK);
  end else begin
    started_after = (start - request) / ACLK_NS;
    earliest = started_after + real'(qaccept) - 2.0;
    latest = started_after + real'(qaccept) + real'(PARTNER_HOLD_SLACK);
  end
  $display("RESULT qchan_partner_reset round=%0d state=%s qaccept=%0d pwr_req=%s started_aclk=%0.1f deny_aclk=%0.1f bound_aclk=%0.1f..%0.1f",
           round, name, qaccept, held ? "held" : "sent", started_after, deny_after, earliest,
           latest);
  if (deny_after > latest)
    tb_error($sformatf("round %0d: %s denied %0.1f aclk cycles after QREQn fell, bound %0.1f (QACCEPT %0d, PWR_REQ %s)",
                       round, name, deny_after, latest, qaccept,
                       held ? "never on the sideband" : $sformatf("began %0.1f cycles in", started_after)));
  if (deny_after < earliest)
    tb_error($sformatf("round %0d: %s denied %0.1f aclk cycles after QREQn fell, earlier than %0.1f (QACCEPT %0d, PWR_REQ %s)",
                       round, name, deny_after, earliest, qaccept,
                       held ? "never on the sideband" : $sformatf("began %0.1f cycles in", started_after)));

  // The deny leaves A's link ACTIVE and out of SLEEP and OFF
  read_reg(0, CD_LINK_STS, value);
  tb_note($sformatf("round %0d: die A CD_LINK_STS %h after the %s deny", round, value, name));
  if (value[CD_STS_ACTIVE_BIT] !== 1'b1 || value[3:1] !== CD_LST_ACTIVE ||
      (value[9:8] !== CD_PST_ACTIVE && value[9:8] !== CD_PST_STANDBY))
    tb_error($sformatf("round %0d: die A CD_LINK_STS %h after the %s deny, expected ACTIVE", round,
                       value, name));
endtask

task automatic test_qchan_partner_reset();
  int qaccepts[2] = '{1000, 2000};
  logic [1:0] order[2][3] = '{'{SLEEP, OFF, SLEEP}, '{OFF, SLEEP, OFF}};
  int held_requests = 0;
  bit ok;
  logic [31:0] value;
  watchdog_cycles = 1000000;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  partner_frame_watch = 1;
  fork
    watch_partner_frames();
  join_none

  for (int round = 0; round < 2; round++) begin
    logic [31:0] timers;
    logic [31:0] hold_status;
    logic [31:0] a_sleep_before;
    logic [31:0] a_off_before;
    logic [31:0] residency;
    realtime released;
    longint unsigned start;
    int unsigned axi_before[2];
    int unsigned beats_before[2];
    string sent;
    bit unanswered;

    // Traffic both ways, then a quiet link with every ACK home
    unanswered = 0;
    start_mixed_traffic(20, 2, 2);
    drain(DRAIN_CYCLES, ok);
    if (!ok) return;
    wait_lclk(2000);

    read_reg(0, CD_PWR_TMR, timers);
    write_reg(0, CD_PWR_TMR, {timers[31:16], 16'(qaccepts[round])});
    write_reg(0, CD_ERR_STS, 32'hFFFF_FFFF);
    read_reg(0, CD_RES0 + 12'd8, a_sleep_before);
    read_reg(0, CD_RES0 + 12'd12, a_off_before);
    for (int l = 0; l < 16; l++) partner_mapped[l] = lane_ab.mon.logical_to_physical[l];

    // B's auxiliary domain is held in reset through three requests and one answer time more
    lane_ab.mon.reinit_pending = 1;
    lane_ba.mon.reinit_pending = 1;
    lane_ab.mon.allow_cut = 1;
    lane_ba.mon.allow_cut = 1;
    #0.7;
    assert_reset(1, 1);
    tb_note($sformatf("round %0d: die B auxiliary reset asserted", round));
    partner_hold = 1;
    fork
      watch_partner_hold();
    join_none
    repeat (200) @(posedge aclk_a);

    for (int phase = 0; phase < 3 && !unanswered; phase++) begin
      bit held;
      bit answered;
      partner_reset_request(round, order[round][phase], qaccepts[round], held, answered);
      unanswered = !answered;
      if (held) held_requests++;
      repeat (100) @(posedge aclk_a);
    end
    read_reg(0, CD_ERR_STS, hold_status);
    if ((hold_status & ~ERR_SB) != 0)
      tb_error($sformatf("round %0d: die A CD_ERR_STS %h with its partner in reset", round,
                         hold_status));
    if (!unanswered) repeat (qaccepts[round]) @(posedge aclk_a);

    // B's RESET frame is link loss at A, and both dies stay DOWN until TRAIN
    @(posedge aclk_b);
    #0.3;
    release_reset(1, 1);
    released = $realtime;
    partner_hold = 0;

    // A request left hanging shows whether it ends once B is back; only a deny lets the round go on
    if (unanswered) begin
      int waited = 0;
      string answer = "none";
      while (die_a.qacceptn !== 1'b0 && die_a.qdeny !== 1'b1 && waited < 40000) begin
        @(posedge aclk_a);
        waited++;
      end
      if (die_a.qdeny === 1'b1) answer = "deny";
      else if (die_a.qacceptn === 1'b0) answer = "accept";
      $display("RESULT qchan_partner_reset round=%0d unanswered_request answer_after_release=%s aclk=%0d",
               round, answer, waited);
      die_a.qch.withdraw(20000);
      if (answer != "deny") return;
    end
    start = lclk_cycle;
    do read_reg(0, CD_LINK_STS, value);
    while (value[3:1] != CD_LST_DOWN && lclk_cycle - start < 20000);
    $display("RESULT qchan_partner_reset round=%0d a_down_after_release_lclk=%0d hold_err_sts=%h",
             round, lclk_cycle - start, hold_status);
    if (value[3:1] != CD_LST_DOWN)
      tb_error($sformatf("round %0d: die A CD_LINK_STS %h, not DOWN after die B's reset ended",
                         round, value));
    read_reg(0, CD_ERR_STS, value);
    if (value[CD_ERR_LINK_DOWN_BIT] !== 1'b1 || (value & ~(ERR_LINK_DOWN | ERR_SB)) != 0)
      tb_error($sformatf("round %0d: die A CD_ERR_STS %h after the partner's reset, expected LINK_DOWN alone (SB open)",
                         round, value));
    if (value[CD_ERR_SB_BIT] === 1'b0) begin
      read_reg(0, CD_ERR_LOG, value);
      if (value[7:0] !== 8'(CD_ERR_LINK_DOWN_BIT))
        tb_error($sformatf("round %0d: die A CD_ERR_LOG %h, expected the LINK_DOWN bit", round,
                           value));
    end
    read_reg(1, CD_ERR_STS, value);
    if ((value & ~ERR_SB) != 0)
      tb_error($sformatf("round %0d: die B CD_ERR_STS %h after its own reset", round, value));
    wait_lclk(2000);
    read_reg(0, CD_LINK_STS, value);
    if (value[3:1] != CD_LST_DOWN)
      tb_error($sformatf("round %0d: die A CD_LINK_STS %h before TRAIN, expected DOWN", round,
                         value));
    read_reg(1, CD_LINK_STS, value);
    if (value[3:1] != CD_LST_DOWN)
      tb_error($sformatf("round %0d: die B CD_LINK_STS %h before TRAIN, expected DOWN", round,
                         value));

    // Retrain, then traffic through the scoreboards
    lane_ab.mon.allow_cut = 0;
    lane_ba.mon.allow_cut = 0;
    bring_up(WIDTH_X16 | SPARE_EN, ok);
    if (!ok) return;
    if (lane_ab.mon.reinit_pending || lane_ba.mon.reinit_pending)
      tb_error($sformatf("round %0d: no fresh training seen on the lanes", round));
    for (int d = 0; d < 2; d++) begin
      read_reg(d, CD_LINK_STS, value);
      if (value[9:8] !== CD_PST_ACTIVE && value[9:8] !== CD_PST_STANDBY)
        tb_error($sformatf("round %0d: die %s CD_LINK_STS %h after training", round,
                           d ? "B" : "A", value));
    end
    axi_before[0] = axi_ab.writes_checked + axi_ab.reads_checked;
    axi_before[1] = axi_ba.writes_checked + axi_ba.reads_checked;
    beats_before[0] = stream_ab.beats_checked;
    beats_before[1] = stream_ba.beats_checked;
    start_mixed_traffic(30, 3, 2);
    drain(DRAIN_CYCLES, ok);
    if (!ok) return;
    $display("RESULT qchan_partner_reset round=%0d after_axi=%0d/%0d after_beats=%0d/%0d", round,
             axi_ab.writes_checked + axi_ab.reads_checked - axi_before[0],
             axi_ba.writes_checked + axi_ba.reads_checked - axi_before[1],
             stream_ab.beats_checked - beats_before[0], stream_ba.beats_checked - beats_before[1]);
    if (axi_ab.writes_checked + axi_ab.reads_checked == axi_before[0] ||
        axi_ba.writes_checked + axi_ba.reads_checked == axi_before[1] ||
        stream_ab.beats_checked == beats_before[0] || stream_ba.beats_checked == beats_before[1])
      tb_error($sformatf("round %0d: traffic after the retrain was not checked both ways", round));

    // Opcode, sequence bit and payload bits 1:0 of A's frames since the release, ACKs left out
    sent = "";
    foreach (partner_frame[i])
      if (partner_frame_start[i] >= released && partner_frame[i][63:58] != 6'h02)
        sent = {sent, $sformatf(" %02h/%0d/%0d%s", partner_frame[i][63:58], partner_frame[i][57],
                                partner_frame[i][9:8], partner_frame_resent[i] ? "r" : "")};
    $display("RESULT qchan_partner_reset round=%0d a_frames_after_release=%s", round, sent);

    // Neither die spent a cycle in SLEEP or OFF
    read_reg(0, CD_RES0 + 12'd8, residency);
    if (residency != a_sleep_before)
      tb_error($sformatf("round %0d: die A CD_RES2 went from %0d to %0d", round, a_sleep_before,
                         residency));
    read_reg(0, CD_RES0 + 12'd12, residency);
    if (residency != a_off_before)
      tb_error($sformatf("round %0d: die A CD_RES3 went from %0d to %0d", round, a_off_before,
                         residency));
    for (int s = 2; s < 4; s++) begin
      read_reg(1, CD_RES0 + 12'(4 * s), residency);
      if (residency != 0)
        tb_error($sformatf("round %0d: die B CD_RES%0d reads %0d after its reset", round, s,
                           residency));
    end
  end
  partner_frame_watch = 0;
  $display("RESULT qchan_partner_reset held_requests=%0d of 6", held_requests);
  if (held_requests == 0)
    tb_error("no PWR_REQ was kept off the sideband, so the four-times rule was not exercised");
endtask

task automatic run_power_test(input string name, output bit found);
  found = 1;
  case (name)
    "reset_link_b": fork test_reset_one(1, 0, RESET_IN_ACTIVE); join
    "reset_aux_b": fork test_reset_one(1, 1, RESET_IN_ACTIVE); join
    "reset_train": fork test_reset_one(1, 0, RESET_IN_TRAINING); join
    "reset_sleep": fork test_reset_one(0, 0, RESET_IN_SLEEP); join
    "wake_causes": fork test_wake_causes(); join
    "qchan_sleep_both": fork test_qchan_cycle(SLEEP); join
    "qchan_off_both": fork test_qchan_cycle(OFF); join
    "qchan_sleep_awake": fork test_qchan_cycle(SLEEP, 0); join
    "qchan_off_awake": fork test_qchan_cycle(OFF, 0); join
    "qchan_remote_wake": fork test_qchan_remote_wake(); join
    "qchan_partner_busy": fork test_qchan_partner_busy(); join
    "qchan_replay_accept": fork test_qchan_replay_accept(); join
    "train_linkdown_race": fork test_train_linkdown_race(); join
    "qchan_deny_queued": fork test_qchan_deny_queued(); join
    "qchan_partner_reset": fork test_qchan_partner_reset(); join
    "starved_answer": fork test_starved_answer(); join
    default: found = 0;
  endcase
endtask
