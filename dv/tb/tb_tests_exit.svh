// Request ports across OFF and SLEEP exits, included in tb_top

localparam logic [31:0] DISABLE = 32'h4;
localparam logic [31:0] SYNC_LANE_WORD = 32'h3C5A_A5C3;
// An AXI request at a die whose link is DOWN is taken and answered at once. We allow a generous
// 2,000 cycles, so only a port that stays closed fails.
localparam int DOWN_ANSWER_BOUND = 2000;

// Watchers of the request ports while a die leaves OFF
bit exit_watch = 0;
bit exit_synced[2];
longint exit_sync_cycle[2];
longint exit_power_cycle[2];

function automatic string die_name(bit on_b);
  return on_b ? "B" : "A";
endfunction

// ARREADY, AWREADY, TREADY and s_flit_ready of a die
function automatic logic [3:0] request_readies(bit on_b);
  return on_b ? {die_b.s_axi_arready, die_b.s_axi_awready, die_b.s_axis_tready, die_b.s_flit_ready}
              : {die_a.s_axi_arready, die_a.s_axi_awready, die_a.s_axis_tready, die_a.s_flit_ready};
endfunction

function automatic bit sync_on_lanes(bit on_b);
  logic [575:0] words = on_b ? b_tx_data : a_tx_data;
  for (int l = 0; l < 18; l++) if (words[32*l+:32] === SYNC_LANE_WORD) return 1;
  return 0;
endfunction

// Every request port of the die stays closed until its own SYNC is on its transmit lanes, which
// comes before the die reports ACTIVE
task automatic watch_ports_closed(input bit on_b);
  bit reported = 0;
  exit_synced[on_b] = 0;
  exit_power_cycle[on_b] = -1;
  while (exit_watch) begin
    logic [3:0] readies;
    @(posedge lclk);
    if (exit_power_cycle[on_b] < 0 && (on_b ? die_b.link_pwr_en : die_a.link_pwr_en) === 1'b1)
      exit_power_cycle[on_b] = longint'(lclk_cycle);
    if (sync_on_lanes(on_b)) begin
      exit_synced[on_b] = 1;
      exit_sync_cycle[on_b] = longint'(lclk_cycle);
      break;
    end
    readies = request_readies(on_b);
    if (readies !== 4'b0 && !reported) begin
      tb_error($sformatf(
               "die %s ARREADY/AWREADY/TREADY/s_flit_ready %b before the link is ACTIVE, %0d cycles after link_pwr_en rose",
               die_name(on_b), readies,
               exit_power_cycle[on_b] < 0 ? -1 : longint'(lclk_cycle) - exit_power_cycle[on_b]));
      reported = 1;
    end
  end
endtask

// A 2-beat read, a 2-beat write, a one-beat packet and a raw flit, held at one die's ports
task automatic offer_exit_work(input bit on_b, input int variant);
  logic [7:0] read_id = 8'(16 * variant + 1);
  logic [7:0] write_id = 8'(16 * variant + 2);
  logic [47:0] base = REGION_BASIC + (on_b ? 48'h10_0000 : 48'h0) + 48'(variant * 32'h1000);
  tb_note($sformatf("read, write, packet and raw flit offered at die %s", die_name(on_b)));
  if (on_b) begin
    die_b.axi.axi_read(read_id, base, 1, 6, BURST_INCR);
    die_b.axi.axi_write(write_id, base + 48'h800, 1, 6, BURST_INCR);
    die_b.stream_src.stream_send(8'(variant + 1), 8'd3, 8'(variant), 64);
    die_b.flit_src.flit_send(1);
  end else begin
    die_a.axi.axi_read(read_id, base, 1, 6, BURST_INCR);
    die_a.axi.axi_write(write_id, base + 48'h800, 1, 6, BURST_INCR);
    die_a.stream_src.stream_send(8'(variant + 1), 8'd3, 8'(variant), 64);
    die_a.flit_src.flit_send(1);
  end
endtask

typedef struct packed {
  int unsigned reads;
  int unsigned data;
  int unsigned writes;
  int unsigned beats;
  int unsigned flits;
  int unsigned errors;
} exit_counts_t;

// Work from one die checked by the reference models, and error responses at its s_axi
function automatic exit_counts_t exit_counts(bit on_b);
  exit_counts_t counts;
  counts.reads = on_b ? axi_ba.reads_checked : axi_ab.reads_checked;
  counts.data = on_b ? axi_ba.reads_data_checked : axi_ab.reads_data_checked;
  counts.writes = on_b ? axi_ba.writes_checked : axi_ab.writes_checked;
  counts.beats = on_b ? stream_ba.beats_checked : stream_ab.beats_checked;
  counts.flits = on_b ? flit_ba.flits_checked : flit_ab.flits_checked;
  counts.errors = on_b ? die_b.axi.b_errors + die_b.axi.r_errors
                       : die_a.axi.b_errors + die_a.axi.r_errors;
  return counts;
endfunction

function automatic exit_counts_t counts_since(bit on_b, exit_counts_t earlier);
  exit_counts_t now = exit_counts(on_b);
  exit_counts_t delta;
  delta.reads = now.reads - earlier.reads;
  delta.data = now.data - earlier.data;
  delta.writes = now.writes - earlier.writes;
  delta.beats = now.beats - earlier.beats;
  delta.flits = now.flits - earlier.flits;
  delta.errors = now.errors - earlier.errors;
  return delta;
endfunction

function automatic bit exit_work_done(exit_counts_t delta, bit expected);
  return delta.reads >= 32'(expected) && delta.writes >= 32'(expected) &&
         delta.beats >= 32'(expected) && delta.flits >= 32'(expected);
endfunction

// OFF from one die. Work is held at both dies in OFF, or with `late` only at the partner, from
// the moment the initiator's QREQn rises while the partner still waits for the WAKE.
task automatic off_exit_round(input bit initiator_b, input bit late);
  bit ok;
  bit accepted;
  logic [31:0] value;
  bit work_at[2];
  int variant = 2 * initiator_b + late;
  string when = $sformatf("OFF from %s, work at both dies in OFF", die_name(initiator_b));
  exit_counts_t earlier[2];
  exit_counts_t delta[2];
  longint unsigned raised;
  int waited;

  if (late)
    when = $sformatf("OFF from %s, work at the partner after QREQn rose", die_name(initiator_b));
  work_at[initiator_b] = !late;
  work_at[!initiator_b] = 1;
  earlier[0] = exit_counts(0);
  earlier[1] = exit_counts(1);

  // Enter OFF on a quiet link
  wait_lclk(200 + $urandom % 400);
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  qchan(initiator_b, OFF, accepted);
  if (!accepted) begin
    tb_error($sformatf("%s: request denied on a quiet link", when));
    qchan_withdraw(initiator_b);
    return;
  end
  for (int d = 0; d < 2; d++) begin
    longint unsigned start = lclk_cycle;
    do read_reg(d, CD_LINK_STS, value);
    while ((value[9:8] !== CD_PST_OFF || value[0]) && lclk_cycle - start < 5000);
    if (value[9:8] !== CD_PST_OFF || value[0])
      tb_error($sformatf("%s: die %s CD_LINK_STS %h, expected OFF", when, die_name(d), value));
  end
  check_low_power(OFF, when);

  exit_watch = 1;
  fork
    watch_ports_closed(0);
    watch_ports_closed(1);
  join_none
  wait_lclk(3000);

  // Work arrives, then the SoC raises QREQn
  if (!late) begin
    offer_exit_work(0, variant);
    offer_exit_work(1, variant);
    waited = 0;
    while ((initiator_b ? die_b.qactive : die_a.qactive) !== 1'b1 && waited < 20000) begin
      wait_lclk(1);
      waited++;
    end
    if ((initiator_b ? die_b.qactive : die_a.qactive) !== 1'b1)
      tb_error($sformatf("%s: QACTIVE did not rise for work held in OFF", when));
  end
  raised = lclk_cycle;
  fork
    qchan_withdraw(initiator_b);
    if (late) begin
      wait ((initiator_b ? die_b.qreqn : die_a.qreqn) === 1'b1);
      offer_exit_work(!initiator_b, variant);
    end
  join

  // Full training, then the held work goes through
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES * 2, ok);
  die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES * 2, ok);
  wait_lclk(16);
  exit_watch = 0;
  for (int d = 0; d < 2; d++)
    if (!exit_synced[d]) tb_error($sformatf("%s: no SYNC from die %s after the wake", when, die_name(d)));
  if (lane_ab.mon.reinit_pending || lane_ba.mon.reinit_pending)
    tb_error($sformatf("%s: no fresh training seen on the lanes", when));
  lane_ab.mon.reinit_pending = 0;
  lane_ba.mon.reinit_pending = 0;

  // A transaction answered early with SLVERR never settles in the reference model, so we wait
  // for the sources and the counts here and leave the full drain to the end of the test
  waited = 0;
  do begin
    wait_lclk(16);
    waited += 16;
    delta[0] = counts_since(0, earlier[0]);
    delta[1] = counts_since(1, earlier[1]);
  end while (!(sources_idle() && exit_work_done(delta[0], work_at[0]) &&
               exit_work_done(delta[1], work_at[1])) && waited < 6000);

  for (int d = 0; d < 2; d++) begin
    int unsigned expected = work_at[d];
    $display("RESULT off_exit_ports initiator=%s late=%0d die=%s sync_after_qreqn=%0d reads=%0d data=%0d writes=%0d beats=%0d flits=%0d error_responses=%0d",
             die_name(initiator_b), late, die_name(d), exit_sync_cycle[d] - longint'(raised),
             delta[d].reads, delta[d].data, delta[d].writes, delta[d].beats, delta[d].flits,
             delta[d].errors);
    if (delta[d].errors != 0)
      tb_error($sformatf("%s: %0d error responses at die %s to work held across the exit", when,
                         delta[d].errors, die_name(d)));
    if (delta[d].reads != expected || delta[d].data != expected || delta[d].writes != expected)
      tb_error($sformatf("%s: %0d reads (%0d with data checked) and %0d writes from die %s carried, expected %0d each",
                         when, delta[d].reads, delta[d].data, delta[d].writes, die_name(d),
                         expected));
    if (delta[d].beats != expected || delta[d].flits != expected)
      tb_error($sformatf("%s: %0d stream beats and %0d raw flits from die %s delivered, expected %0d each",
                         when, delta[d].beats, delta[d].flits, die_name(d), expected));
  end
endtask

// +INITIATOR=B takes OFF from die B
task automatic test_off_exit_ports();
  bit ok;
  string initiator = "A";
  void'($value$plusargs("INITIATOR=%s", initiator));
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  off_exit_round(initiator == "B", 0);
  off_exit_round(initiator == "B", 1);
  expect_no_slverr("off_exit_ports");
endtask

// SLEEP from A, DISABLE written in SLEEP on one die, then the wake
task automatic sleep_disable_round(input bit disable_b);
  bit ok;
  bit accepted;
  logic [31:0] value;
  string when = $sformatf("DISABLE on %s in SLEEP", die_name(disable_b));
  int unsigned reads_done[2];
  int unsigned read_errors[2];
  longint answered[2];
  longint unsigned start;

  wait_lclk(200 + $urandom % 400);
  qchan(0, SLEEP, accepted);
  if (!accepted) begin
    tb_error($sformatf("%s: SLEEP request denied on a quiet link", when));
    qchan_withdraw(0);
    return;
  end
  for (int d = 0; d < 2; d++) begin
    start = lclk_cycle;
    do read_reg(d, CD_LINK_STS, value);
    while ((value[9:8] !== CD_PST_SLEEP || value[0]) && lclk_cycle - start < 5000);
    if (value[9:8] !== CD_PST_SLEEP || value[0])
      tb_error($sformatf("%s: die %s CD_LINK_STS %h, expected SLEEP", when, die_name(d), value));
  end
  check_low_power(SLEEP, when);

  set_loss(1);
  wait_lclk(500);
  write_reg(disable_b, CD_LINK_CTRL, DISABLE);
  tb_note($sformatf("DISABLE written on die %s in SLEEP", die_name(disable_b)));
  wait_lclk(200);
  qchan_withdraw(0);

  // Both dies awake and DOWN
  for (int d = 0; d < 2; d++) begin
    start = lclk_cycle;
    do read_reg(d, CD_LINK_STS, value);
    while ((value[3:1] !== CD_LST_DOWN || value[9:8] === CD_PST_SLEEP) &&
           lclk_cycle - start < TRAIN_CYCLES);
    if (value[3:1] !== CD_LST_DOWN || value[9:8] === CD_PST_SLEEP)
      tb_error($sformatf("%s: die %s CD_LINK_STS %h after the wake, expected awake and DOWN", when,
                         die_name(d), value));
  end

  tb_note("both dies awake and DOWN");

  // One read at each die, answered with SLVERR
  reads_done = '{die_a.axi.reads_done, die_b.axi.reads_done};
  read_errors = '{die_a.axi.r_errors, die_b.axi.r_errors};
  answered = '{-1, -1};
  die_a.axi.axi_read(8'd7, REGION_BASIC + 48'h2_0000, 0, 6, BURST_INCR);
  die_b.axi.axi_read(8'd7, REGION_BASIC + 48'h12_0000, 0, 6, BURST_INCR);
  start = lclk_cycle;
  while ((answered[0] < 0 || answered[1] < 0) && lclk_cycle - start < DOWN_ANSWER_BOUND) begin
    wait_lclk(1);
    if (answered[0] < 0 && die_a.axi.reads_done != reads_done[0]) answered[0] = lclk_cycle - start;
    if (answered[1] < 0 && die_b.axi.reads_done != reads_done[1]) answered[1] = lclk_cycle - start;
  end
  $display("RESULT sleep_disable disable_on=%s answer_cycles=%0d/%0d", die_name(disable_b),
           answered[0], answered[1]);
  for (int d = 0; d < 2; d++) begin
    if (answered[d] < 0)
      tb_error($sformatf("%s: die %s read not answered within %0d cycles while the link is DOWN (ARREADY %b)",
                         when, die_name(d), DOWN_ANSWER_BOUND,
                         d ? die_b.s_axi_arready : die_a.s_axi_arready));
    else if ((d ? die_b.axi.r_errors : die_a.axi.r_errors) == read_errors[d])
      tb_error($sformatf("%s: die %s read answered without SLVERR while the link is DOWN", when,
                         die_name(d)));
  end

  // CD_ERR_STS.SLVERR on each die that answered one
  for (int d = 0; d < 2; d++) begin
    if ((d ? die_b.axi.r_errors : die_a.axi.r_errors) == read_errors[d]) continue;
    start = lclk_cycle;
    do read_reg(d, CD_ERR_STS, value);
    while (!value[CD_ERR_SLVERR_BIT] && lclk_cycle - start < 1000);
    if (!value[CD_ERR_SLVERR_BIT])
      tb_error($sformatf("%s: die %s CD_ERR_STS %h lacks SLVERR after answering SLVERR", when,
                         die_name(d), value));
  end

  // TRAIN on both dies brings the link back
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  write_reg(0, CD_LINK_CTRL, TRAIN);
  write_reg(1, CD_LINK_CTRL, TRAIN);
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  die_a.axi.wait_idle(20000, ok);
  die_b.axi.wait_idle(20000, ok);
  wait_lclk(100);
  set_loss(0);
  lane_ab.mon.reinit_pending = 0;
  lane_ba.mon.reinit_pending = 0;
  write_reg(0, CD_ERR_STS, 32'hFF);
  write_reg(1, CD_ERR_STS, 32'hFF);

  // A write and its read back each way, with OKAY
  for (int d = 0; d < 2; d++) begin
    int unsigned errors = die_a.axi.b_errors + die_a.axi.r_errors + die_b.axi.b_errors +
        die_b.axi.r_errors;
    int unsigned data_checked = d ? axi_ba.reads_data_checked : axi_ab.reads_data_checked;
    logic [47:0] address = REGION_BASIC + (d ? 48'h10_0000 : 48'h0) + 48'h3_0000;
    if (d) die_b.axi.axi_write(8'd8, address, 0, 6, BURST_INCR);
    else die_a.axi.axi_write(8'd8, address, 0, 6, BURST_INCR);
    axi_settle(d, "write after the new training");
    if (d) die_b.axi.axi_read(8'd8, address, 0, 6, BURST_INCR);
    else die_a.axi.axi_read(8'd8, address, 0, 6, BURST_INCR);
    axi_settle(d, "read after the new training");
    if (die_a.axi.b_errors + die_a.axi.r_errors + die_b.axi.b_errors + die_b.axi.r_errors != errors)
      tb_error($sformatf("%s: error response from die %s after the new training", when, die_name(d)));
    if ((d ? axi_ba.reads_data_checked : axi_ab.reads_data_checked) == data_checked)
      tb_error($sformatf("%s: read back at die %s not checked against the reference memory", when,
                         die_name(d)));
  end
endtask

// +DISABLE_ON=B writes DISABLE on die B
task automatic test_sleep_disable();
  bit ok;
  string writer = "A";
  void'($value$plusargs("DISABLE_ON=%s", writer));
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  sleep_disable_round(writer == "B");
endtask
