// Top-level tests, included in tb_top; each test is a task selected by +TEST

localparam logic [31:0] WIDTH_X16 = 32'd0;
localparam logic [31:0] WIDTH_X8 = 32'd1;
localparam logic [31:0] WIDTH_X4 = 32'd2;
localparam logic [31:0] SPARE_EN = 32'h4;
localparam logic [31:0] WPOL_EN = 32'h8;
localparam logic [31:0] AUTO_TRAIN = 32'h20;
localparam logic [31:0] TRAIN = 32'h1;
localparam logic [31:0] RETRAIN = 32'h2;
localparam logic [31:0] ACTIVE = 32'h1;
localparam logic [1:0] SLEEP = 2'd2;
localparam logic [1:0] OFF = 2'd3;
localparam int TRAIN_CYCLES = 20000;
localparam int DRAIN_CYCLES = 60000;
// Control flit causes, and the answer to a starved flag at x16
localparam int CAUSES = 9;
localparam int STARVED_ANSWER_X16 = 64;
// Figure targets without and with FEC
localparam int STREAM_TARGET_PCT = 90;
localparam int STREAM_TARGET_FEC_PCT = 84;
localparam int AR_LATENCY_TARGET = 24;
localparam int AR_LATENCY_TARGET_FEC = 24;
localparam int CREDIT_LOOP_TARGET = 64;
localparam int CREDIT_LOOP_TARGET_FEC = 64;

// Memory windows: each direction's traffic stays in its own region
localparam logic [47:0] REGION_BASIC = 48'h0000_1000_0000;
localparam logic [47:0] REGION_RANDOM = 48'h0000_2000_0000;
localparam logic [47:0] REGION_STREAM = 48'h0000_3000_0000;

// Tests write CD_LINK_CFG whole, so the FEC bits go into every write. Runs without FEC write
// nothing more than before.
function automatic logic [31:0] fec_config(bit on_b);
  return fec_on() ? fec_cfg(on_b) : 32'h0;
endfunction

// Extra RESULT fields of a run with FEC on
function automatic string fec_fields();
  return fec_on() ? $sformatf(" fec=1 slots_per_flit=%0d", flit_slots()) : "";
endfunction

function automatic int flit_slots();
  return fec_on() ? 14 : 15;
endfunction

// Resets and bring-up
task automatic wait_lclk(input int cycles);
  repeat (cycles) @(posedge lclk);
endtask

task automatic reset_both();
  lrst_n_a = 1'b0;
  arst_n_a = 1'b0;
  lrst_n_b = 1'b0;
  arst_n_b = 1'b0;
  wait_lclk(100);
  arst_n_a = 1'b1;
  arst_n_b = 1'b1;
  wait_lclk(20);
  lrst_n_a = 1'b1;
  lrst_n_b = 1'b1;
  wait_lclk(100);
endtask

// Configure both dies, train from die A and wait for ACTIVE on both
task automatic bring_up(input logic [31:0] config_bits, output bit ok);
  bit ok_a;
  bit ok_b;
  // Diagnostic only: wait for the sideband before TRAIN
  if ($test$plusargs("WAIT_SB")) die_a.apb.apb_poll(CD_LINK_STS, 32'h800, TRAIN_CYCLES, ok_a);
  die_a.apb.apb_write(CD_LINK_CFG, config_bits | fec_config(0));
  die_b.apb.apb_write(CD_LINK_CFG, config_bits | AUTO_TRAIN | fec_config(1));
  die_a.apb.apb_write(CD_LINK_CTRL, TRAIN);
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok_a);
  die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok_b);
  ok = ok_a && ok_b;
  if (ok) begin
    tb_note("link ACTIVE on both dies");
    // Only with FEC on, so runs without it keep their timing
    if (fec_on()) check_fec_mode("bring-up");
  end
endtask

// CD_LINK_STS.FEC on both dies against the mode the run asked for
task automatic check_fec_mode(input string when);
  logic [31:0] status_a;
  logic [31:0] status_b;
  die_a.apb.apb_read(CD_LINK_STS, status_a);
  die_b.apb.apb_read(CD_LINK_STS, status_b);
  if (status_a[CD_STS_FEC_BIT] !== fec_on() || status_b[CD_STS_FEC_BIT] !== fec_on())
    tb_error($sformatf("%s: CD_LINK_STS.FEC reads %b on A and %b on B, expected %0d", when,
                       status_a[CD_STS_FEC_BIT], status_b[CD_STS_FEC_BIT], fec_on()));
endtask

// CD_LINK_STS fields after training
task automatic check_link_status(input string die, input logic [31:0] status, input int width_code,
                                 input bit reversed);
  if (status[CD_STS_ACTIVE_BIT] !== 1'b1)
    tb_error($sformatf("die %s CD_LINK_STS %h: not ACTIVE", die, status));
  if (status[3:1] !== CD_LST_ACTIVE)
    tb_error($sformatf(
             "die %s CD_LINK_STS %h: LSTATE %0d, expected ACTIVE", die, status, status[3:1]));
  if (status[5:4] !== 2'(width_code) || status[7:6] !== 2'(width_code))
    tb_error($sformatf(
             "die %s CD_LINK_STS %h: widths %0d/%0d, expected %0d",
             die,
             status,
             status[5:4],
             status[7:6],
             width_code
             ));
  if (status[9:8] !== CD_PST_ACTIVE && status[9:8] !== CD_PST_STANDBY)
    tb_error($sformatf(
             "die %s CD_LINK_STS %h: power state %0d after training", die, status, status[9:8]));
  if (status[10] !== reversed)
    tb_error($sformatf(
             "die %s CD_LINK_STS %h: REVERSED %0d, expected %0d", die, status, status[10], reversed
             ));
  if (status[11] !== 1'b1)
    tb_error($sformatf("die %s CD_LINK_STS %h: sideband not up", die, status));
endtask

// Receive lane map of die `rx` given the transmitter's good lanes and the channel's reversal
task automatic check_rx_map(input string die, input bit use_b, input logic [17:0] tx_good,
                            input bit reversed, input bit spare, input int width);
  logic [31:0] map_word[3];
  int tx_lane[$];
  for (int p = 0; p < 18; p++) if (tx_good[p] && (spare || p < 16)) tx_lane.push_back(p);
  for (int r = 0; r < 3; r++) begin
    if (use_b) die_b.apb.apb_read(CD_RX_MAP0 + 12'(4 * r), map_word[r]);
    else die_a.apb.apb_read(CD_RX_MAP0 + 12'(4 * r), map_word[r]);
  end
  for (int l = 0; l < width && l < tx_lane.size(); l++) begin
    int expected = reversed ? 17 - tx_lane[l] : tx_lane[l];
    int seen = int'(map_word[l/6][5*(l%6)+:5]);
    if (seen != expected)
      tb_error($sformatf(
               "die %s CD_RX_MAP logical lane %0d on receive lane %0d, expected %0d",
               die,
               l,
               seen,
               expected
               ));
  end
endtask

// Random AXI burst inside a window, legal for AXI4
task automatic random_burst(input logic [47:0] base, input int span, input int max_len,
                            output logic [47:0] address, output int len, output int size,
                            output logic [1:0] burst);
  int pick = $urandom % 100;
  int bytes;
  size  = ($urandom % 3 == 0) ? $urandom % 7 : 6;
  bytes = 1 << size;
  if (pick < 15) begin
    burst = BURST_WRAP;
    len = (2 << ($urandom % 4)) - 1;
    address = base + 48'((($urandom % span) / (bytes * (len + 1))) * (bytes * (len + 1)));
    address = address + 48'(($urandom % (len + 1)) * bytes);
  end else if (pick < 25) begin
    burst = BURST_FIXED;
    len = $urandom % 16;
    address = base + 48'((($urandom % span) / bytes) * bytes);
  end else begin
    int page_left;
    burst   = BURST_INCR;
    address = base + 48'($urandom % span);
    if ($urandom % 2) address = (address / bytes) * bytes;
    page_left = (4096 - int'(address % 4096) + bytes - 1) / bytes;
    len = $urandom % (max_len + 1);
    if (len > page_left - 1) len = page_left - 1;
    if (len > 255) len = 255;
  end
endtask

task automatic random_axi(input bit from_a, input int count, input logic [47:0] base,
                          input int span, input int read_pct, input int max_len);
  for (int n = 0; n < count; n++) begin
    logic [47:0] address;
    int len;
    int size;
    logic [1:0] burst;
    logic [7:0] id = 8'($urandom % 16);
    random_burst(base, span, max_len, address, len, size, burst);
    if (chance(read_pct)) begin
      if (from_a) die_a.axi.axi_read(id, address, len, size, burst);
      else die_b.axi.axi_read(id, address, len, size, burst);
    end else begin
      if (from_a) die_a.axi.axi_write(id, address, len, size, burst);
      else die_b.axi.axi_write(id, address, len, size, burst);
    end
  end
endtask

function automatic bit everything_drained(bit report);
  bit ok = 1;
  ok &= axi_ab.drained(report);
  ok &= axi_ba.drained(report);
  ok &= stream_ab.drained(report);
  ok &= stream_ba.drained(report);
  ok &= flit_ab.drained(report);
  ok &= flit_ba.drained(report);
  return ok;
endfunction

function automatic bit sources_idle();
  return die_a.axi.idle() && die_b.axi.idle() && die_a.stream_src.idle() && die_b.stream_src.idle() &&
         die_a.flit_src.idle() && die_b.flit_src.idle();
endfunction

// Wait until every source has finished and every model has seen its traffic delivered
task automatic drain(input int max_cycles, output bit ok);
  int waited = 0;
  while (!(sources_idle() && everything_drained(
      0
  )) && waited < max_cycles) begin
    wait_lclk(16);
    waited += 16;
  end
  ok = sources_idle() && everything_drained(0);
  if (!ok) begin
    tb_error($sformatf("traffic not drained within %0d cycles", max_cycles));
    if (!sources_idle())
      tb_error($sformatf(
               "sources still busy: axi %0d/%0d stream %0d/%0d raw %0d/%0d",
               die_a.axi.idle(),
               die_b.axi.idle(),
               die_a.stream_src.idle(),
               die_b.stream_src.idle(),
               die_a.flit_src.idle(),
               die_b.flit_src.idle()
               ));
    void'(everything_drained(1));
  end
endtask

function automatic real percent(real part, real whole);
  return whole > 0.0 ? 100.0 * part / whole : 0.0;
endfunction

// Payload at the sink against 64 bytes per cycle over its first to last beat
function automatic real stream_payload_pct(bit at_b);
  real bytes = at_b ? real'(die_b.stream_sink.bytes) : real'(die_a.stream_sink.bytes);
  real cycles = at_b ? real'(die_b.stream_sink.last_cycle - die_b.stream_sink.first_cycle + 1)
                     : real'(die_a.stream_sink.last_cycle - die_a.stream_sink.first_cycle + 1);
  return percent(bytes, cycles * 64.0);
endfunction

task automatic print_counters();
  $display("STAT A->B lanes: flits %0d data %0d control %0d naks %0d replays %0d corrupted %0d",
           lane_ab.mon.flits, lane_ab.mon.data_flits, lane_ab.mon.control_flits, lane_ab.mon.naks,
           lane_ab.mon.replays, lane_ab.mon.flits_corrupted);
  $display("STAT B->A lanes: flits %0d data %0d control %0d naks %0d replays %0d corrupted %0d",
           lane_ba.mon.flits, lane_ba.mon.data_flits, lane_ba.mon.control_flits, lane_ba.mon.naks,
           lane_ba.mon.replays, lane_ba.mon.flits_corrupted);
  $display("STAT axi A->B: writes %0d reads %0d (data checked %0d) slverr %0d/%0d",
           axi_ab.writes_checked, axi_ab.reads_checked, axi_ab.reads_data_checked,
           axi_ab.slverr_writes, axi_ab.slverr_reads);
  $display("STAT axi B->A: writes %0d reads %0d (data checked %0d) slverr %0d/%0d",
           axi_ba.writes_checked, axi_ba.reads_checked, axi_ba.reads_data_checked,
           axi_ba.slverr_writes, axi_ba.slverr_reads);
  $display("STAT stream beats %0d/%0d, raw flits %0d/%0d", stream_ab.beats_checked,
           stream_ba.beats_checked, flit_ab.flits_checked, flit_ba.flits_checked);
endtask

// Memories answer at once, in order and without gaps unless a test asks for more
function automatic void memory_defaults();
  die_a.mem.awready_pct = 100;
  die_a.mem.wready_pct = 100;
  die_a.mem.arready_pct = 100;
  die_a.mem.b_gap_pct = 0;
  die_a.mem.r_gap_pct = 0;
  die_a.mem.write_latency = 2;
  die_a.mem.write_latency_spread = 0;
  die_a.mem.read_latency = 4;
  die_a.mem.read_interleave = 1;
  die_a.mem.w_ahead = 1;
  die_a.mem.coded_fields = 0;
  die_a.mem.alias_bits = 0;
  die_b.mem.awready_pct = 100;
  die_b.mem.wready_pct = 100;
  die_b.mem.arready_pct = 100;
  die_b.mem.b_gap_pct = 0;
  die_b.mem.r_gap_pct = 0;
  die_b.mem.write_latency = 2;
  die_b.mem.write_latency_spread = 0;
  die_b.mem.read_latency = 4;
  die_b.mem.read_interleave = 1;
  die_b.mem.w_ahead = 1;
  die_b.mem.coded_fields = 0;
  die_b.mem.alias_bits = 0;
endfunction

task automatic finish_test();
  bit ok;
  if (error_count == 0) drain(DRAIN_CYCLES, ok);
  error_count += die_a.mem.errors + die_b.mem.errors;
  print_counters();
  test_done = 1;
  if (error_count == 0) $display("TEST PASSED %s", test_name);
  else $display("TEST FAILED %s with %0d errors", test_name, error_count);
  $finish;
endtask

// Bring-up tests
task automatic test_bringup(input int width_code, input bit damaged);
  bit ok;
  logic [31:0] status;
  logic [31:0] id_value;
  logic [31:0] lanes;
  logic [17:0] good = '1;
  int dead = -1;
  int width = width_code == 0 ? 16 : width_code == 1 ? 8 : 4;
  if (damaged) begin
    dead = $urandom % 16;
    for (int p = 0; p < 18; p++) begin
      lane_ab.skew[p] = $urandom % 5;
      lane_ba.skew[p] = $urandom % 5;
    end
    lane_ab.reversed = 1;
    lane_ba.reversed = 1;
    lane_ab.fail_lane = dead;
    lane_ab.fail_cycle = 0;
    lane_ab.fail_garbage = 1;
    good[dead] = 1'b0;
    tb_note($sformatf("reversed lanes, skew up to 4 words, A transmit lane %0d dead", dead));
  end
  reset_both();
  die_a.apb.apb_read(CD_ID, id_value);
  if (id_value !== CD_ID_VALUE) tb_error($sformatf("CD_ID reads %h", id_value));
  bring_up(32'(width_code) | SPARE_EN, ok);
  if (!ok) return;
  wait_lclk(200);

  die_a.apb.apb_read(CD_LINK_STS, status);
  check_link_status("A", status, width_code, damaged);
  die_b.apb.apb_read(CD_LINK_STS, status);
  check_link_status("B", status, width_code, damaged);
  die_b.apb.apb_read(CD_LANE_STS, lanes);
  for (int p = 0; p < 18; p++) begin
    int receive = damaged ? 17 - p : p;
    if (lanes[receive] !== good[p])
      tb_error($sformatf(
               "die B CD_LANE_STS %h: receive lane %0d passed %0d, expected %0d",
               lanes,
               receive,
               lanes[receive],
               good[p]
               ));
  end
  check_rx_map("B", 1, good, damaged, 1, width);
  check_rx_map("A", 0, '1, damaged, 1, width);
  if (lane_ab.mon.width != width || lane_ba.mon.width != width)
    tb_error($sformatf(
             "lane monitors saw SYNC at widths %0d and %0d, expected %0d",
             lane_ab.mon.width,
             lane_ba.mon.width,
             width
             ));

  // A little traffic at the trained width
  random_axi(1, 8, REGION_BASIC, 1 << 16, 50, 15);
  random_axi(0, 8, REGION_BASIC, 1 << 16, 50, 15);
  die_a.stream_src.stream_send(8'd1, 8'd2, 8'd3, 300);
  die_b.stream_src.stream_send(8'd4, 8'd5, 8'd6, 300);
endtask

// AXI basics: directed bursts each way, then read back what was written
task automatic axi_basic_direction(input bit from_a);
  logic [47:0] base = REGION_BASIC + (from_a ? 48'h0 : 48'h10_0000);
  bit ok;
  // Single beats, full and narrow
  for (int size = 0; size <= 6; size++) begin
    logic [47:0] address = base + 48'(size * 128 + (size < 6 ? 3 << size : 0));
    if (from_a) die_a.axi.axi_write(8'(size), address, 0, size, BURST_INCR);
    else die_b.axi.axi_write(8'(size), address, 0, size, BURST_INCR);
  end
  // Bursts of every type and a long one, same ID so they stay in order
  if (from_a) begin
    die_a.axi.axi_write(8'd9, base + 48'h1000, 3, 6, BURST_INCR);
    die_a.axi.axi_write(8'd9, base + 48'h2040, 7, 6, BURST_WRAP);
    die_a.axi.axi_write(8'd9, base + 48'h3000, 15, 6, BURST_FIXED);
    die_a.axi.axi_write(8'd9, base + 48'h4000, 63, 6, BURST_INCR);
    die_a.axi.axi_write(8'd200, base + 48'h5004, 20, 2, BURST_INCR);
  end else begin
    die_b.axi.axi_write(8'd9, base + 48'h1000, 3, 6, BURST_INCR);
    die_b.axi.axi_write(8'd9, base + 48'h2040, 7, 6, BURST_WRAP);
    die_b.axi.axi_write(8'd9, base + 48'h3000, 15, 6, BURST_FIXED);
    die_b.axi.axi_write(8'd9, base + 48'h4000, 63, 6, BURST_INCR);
    die_b.axi.axi_write(8'd200, base + 48'h5004, 20, 2, BURST_INCR);
  end
endtask

task automatic axi_basic_readback(input bit from_a);
  logic [47:0] base = REGION_BASIC + (from_a ? 48'h0 : 48'h10_0000);
  for (int size = 0; size <= 6; size++) begin
    logic [47:0] address = base + 48'(size * 128 + (size < 6 ? 3 << size : 0));
    if (from_a) die_a.axi.axi_read(8'(size + 16), address, 0, size, BURST_INCR);
    else die_b.axi.axi_read(8'(size + 16), address, 0, size, BURST_INCR);
  end
  if (from_a) begin
    die_a.axi.axi_read(8'd9, base + 48'h1000, 3, 6, BURST_INCR);
    die_a.axi.axi_read(8'd9, base + 48'h2040, 7, 6, BURST_WRAP);
    die_a.axi.axi_read(8'd9, base + 48'h3000, 15, 6, BURST_FIXED);
    die_a.axi.axi_read(8'd9, base + 48'h4000, 63, 6, BURST_INCR);
    die_a.axi.axi_read(8'd201, base + 48'h5004, 20, 2, BURST_INCR);
    die_a.axi.axi_read(8'd77, base + 48'h8_0000, 255, 6, BURST_INCR);
  end else begin
    die_b.axi.axi_read(8'd9, base + 48'h1000, 3, 6, BURST_INCR);
    die_b.axi.axi_read(8'd9, base + 48'h2040, 7, 6, BURST_WRAP);
    die_b.axi.axi_read(8'd9, base + 48'h3000, 15, 6, BURST_FIXED);
    die_b.axi.axi_read(8'd9, base + 48'h4000, 63, 6, BURST_INCR);
    die_b.axi.axi_read(8'd201, base + 48'h5004, 20, 2, BURST_INCR);
    die_b.axi.axi_read(8'd77, base + 48'h8_0000, 255, 6, BURST_INCR);
  end
endtask

task automatic test_axi_basic();
  bit ok;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  die_a.axi.partial_strobe_pct = 30;
  die_b.axi.partial_strobe_pct = 30;
  axi_basic_direction(1);
  axi_basic_direction(0);
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  axi_basic_readback(1);
  axi_basic_readback(0);
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  if (axi_ab.reads_data_checked < 10 || axi_ba.reads_data_checked < 10)
    tb_error($sformatf(
             "only %0d and %0d reads were checked against the reference memory",
             axi_ab.reads_data_checked,
             axi_ba.reads_data_checked
             ));
endtask

// Exclusive accesses
localparam logic [31:0] XMON_EN = 32'h10;
localparam logic [47:0] REGION_EXCL = 48'h0000_4000_0000;

function automatic logic [47:0] exclusive_line(bit from_b, int line);
  return REGION_EXCL + (from_b ? 48'h10_0000 : 48'h0) + 48'(line * 64);
endfunction

task automatic exclusive_access(input bit from_b, input bit write, input logic [7:0] id,
                                input int line, input int len);
  logic [47:0] address = exclusive_line(from_b, line);
  if (from_b) begin
    die_b.axi.lock_next = 1'b1;
    if (write) die_b.axi.axi_write(id, address, len, 6, BURST_INCR);
    else die_b.axi.axi_read(id, address, len, 6, BURST_INCR);
    die_b.axi.lock_next = 1'b0;
  end else begin
    die_a.axi.lock_next = 1'b1;
    if (write) die_a.axi.axi_write(id, address, len, 6, BURST_INCR);
    else die_a.axi.axi_read(id, address, len, 6, BURST_INCR);
    die_a.axi.lock_next = 1'b0;
  end
endtask

task automatic plain_write(input bit from_b, input logic [7:0] id, input int line);
  if (from_b) die_b.axi.axi_write(id, exclusive_line(1, line), 0, 6, BURST_INCR);
  else die_a.axi.axi_write(id, exclusive_line(0, line), 0, 6, BURST_INCR);
endtask

task automatic axi_settle(input bit from_b, input string step);
  bit ok;
  if (from_b) die_b.axi.wait_idle(20000, ok);
  else die_a.axi.wait_idle(20000, ok);
  if (!ok) tb_error($sformatf("die %s: %s did not complete", from_b ? "B" : "A", step));
endtask

// One exclusive write, and the outcome the specification gives it
task automatic exclusive_write_expect(input bit from_b, input logic [7:0] id, input int line,
                                      input int len, input bit pass, input string step);
  int unsigned okay_before = from_b ? axi_ba.exclusive_write_okay : axi_ab.exclusive_write_okay;
  int unsigned failed_before = from_b ? axi_ba.exclusive_write_failed :
      axi_ab.exclusive_write_failed;
  int unsigned okay;
  int unsigned failed;
  exclusive_access(from_b, 1, id, line, len);
  axi_settle(from_b, step);
  okay = (from_b ? axi_ba.exclusive_write_okay : axi_ab.exclusive_write_okay) - okay_before;
  failed = (from_b ? axi_ba.exclusive_write_failed : axi_ab.exclusive_write_failed) - failed_before;
  if (okay != (pass ? 1 : 0) || failed != (pass ? 0 : 1))
    tb_error($sformatf("die %s %s: exclusive write of id %0d %s, expected %s", from_b ? "B" : "A",
                       step, id, okay ? "EXOKAY" : failed ? "failed" : "unanswered",
                       pass ? "EXOKAY" : "failed"));
endtask

task automatic exclusive_read_settle(input bit from_b, input logic [7:0] id, input int line,
                                     input int len);
  exclusive_access(from_b, 0, id, line, len);
  axi_settle(from_b, "exclusive read");
endtask

// Reads of every line the exclusive tests touched, checked against the reference memory
task automatic exclusive_readback(input bit from_b, input int lines, input int least);
  int unsigned checked = from_b ? axi_ba.reads_data_checked : axi_ab.reads_data_checked;
  for (int line = 0; line < lines; line++) begin
    if (from_b) die_b.axi.axi_read(8'd40, exclusive_line(1, line), 0, 6, BURST_INCR);
    else die_a.axi.axi_read(8'd40, exclusive_line(0, line), 0, 6, BURST_INCR);
  end
  axi_settle(from_b, "read back");
  checked = (from_b ? axi_ba.reads_data_checked : axi_ab.reads_data_checked) - checked;
  if (checked < least)
    tb_error($sformatf("die %s: %0d of %0d lines read back against the reference memory, %0d needed",
                       from_b ? "B" : "A", checked, lines, least));
endtask

// Directed cases that hold whether the far cd_axm or the far memory answers
task automatic exclusive_directed(input bit from_b);
  // A pair succeeds, and the spent reservation fails the next write
  exclusive_read_settle(from_b, 8'd1, 0, 0);
  exclusive_write_expect(from_b, 8'd1, 0, 0, 1, "pair");
  exclusive_write_expect(from_b, 8'd1, 0, 0, 0, "second write of a pair");

  // Another ID's write in between
  exclusive_read_settle(from_b, 8'd2, 1, 0);
  plain_write(from_b, 8'd3, 1);
  axi_settle(from_b, "write of another ID");
  exclusive_write_expect(from_b, 8'd2, 1, 0, 0, "after another ID's write");

  // No exclusive read at all
  exclusive_write_expect(from_b, 8'd7, 2, 0, 0, "without a reservation");
endtask

task automatic random_exclusive_step(input bit from_b);
  logic [7:0] id = 8'(1 + $urandom % 6);
  int line = 8 + id % 4;
  int pick = $urandom % 10;
  if (pick < 4) begin
    exclusive_access(from_b, 0, id, line, 0);
  end else if (pick < 8) begin
    axi_settle(from_b, "reads ahead of an exclusive write");
    exclusive_access(from_b, 1, id, line, 0);
  end else begin
    plain_write(from_b, 8'(1 + $urandom % 6), 8 + $urandom % 4);
  end
  wait_lclk($urandom % 150);
endtask

// Exclusives pass through to a far memory with its own monitor (XMON_EN clear)
task automatic test_axi_exclusive_pass();
  bit ok;
  reset_both();
  die_a.mem.exclusive_monitor = 1;
  die_b.mem.exclusive_monitor = 1;
  axi_ab.far_exclusive = 1;
  axi_ba.far_exclusive = 1;
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int d = 0; d < 2; d++) exclusive_directed(d);

  // Six IDs on four lines, with plain writes among them, so the memory decides. An exclusive
  // write waits for every read of its die, because AXI4 issues it only after its read completes.
  fork
    for (int n = 0; n < 60; n++) random_exclusive_step(0);
    for (int n = 0; n < 60; n++) random_exclusive_step(1);
  join
  drain(DRAIN_CYCLES, ok);
  for (int d = 0; d < 2; d++) exclusive_readback(d, 12, 8);
  $display("RESULT axi_exclusive_pass exokay_writes=%0d/%0d failed_writes=%0d/%0d exokay_reads=%0d/%0d",
           axi_ab.exclusive_write_okay, axi_ba.exclusive_write_okay, axi_ab.exclusive_write_failed,
           axi_ba.exclusive_write_failed, axi_ab.exclusive_read_okay, axi_ba.exclusive_read_okay);
  $display("RESULT axi_exclusive_pass memory passed=%0d/%0d failed=%0d/%0d reads=%0d/%0d",
           die_b.mem.exclusive_passed, die_a.mem.exclusive_passed, die_b.mem.exclusive_failed,
           die_a.mem.exclusive_failed, die_b.mem.exclusive_reads, die_a.mem.exclusive_reads);
  if (axi_ab.exclusive_write_okay < 2 || axi_ba.exclusive_write_okay < 2 ||
      axi_ab.exclusive_write_failed < 4 || axi_ba.exclusive_write_failed < 4)
    tb_error("too few exclusive writes passed or failed to show both outcomes");
  if (axi_ab.exclusive_write_okay != die_b.mem.exclusive_passed ||
      axi_ab.exclusive_write_failed != die_b.mem.exclusive_failed ||
      axi_ba.exclusive_write_okay != die_a.mem.exclusive_passed ||
      axi_ba.exclusive_write_failed != die_a.mem.exclusive_failed)
    tb_error("exclusive outcomes at s_axi differ from those of the far memory");
  if (axi_ab.exclusive_read_okay != die_b.mem.exclusive_reads ||
      axi_ba.exclusive_read_okay != die_a.mem.exclusive_reads)
    tb_error("EXOKAY reads at s_axi differ from the exclusive reads the far memory answered");
endtask

// Retrain with the link ACTIVE, started by TRAIN on die A
task automatic retrain_now(output bit ok);
  logic [31:0] retrains_before;
  logic [31:0] retrains_after;
  int unsigned aligns = lane_ab.mon.aligns;
  int waited = 0;
  die_a.apb.apb_read(CD_RETRAINS, retrains_before);
  die_a.apb.apb_write(CD_LINK_CTRL, TRAIN);
  while (lane_ab.mon.aligns == aligns && waited < 20000) begin
    wait_lclk(1);
    waited++;
  end
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  die_a.apb.apb_read(CD_RETRAINS, retrains_after);
  if (lane_ab.mon.aligns == aligns || retrains_after == retrains_before) begin
    tb_error($sformatf("TRAIN in ACTIVE did not retrain (CD_RETRAINS %0d to %0d)", retrains_before, retrains_after));
    ok = 0;
  end
endtask

// Link loss from a link-domain reset of die A, then training again
task automatic link_loss_a(output bit ok);
  logic [31:0] value;
  int waited = 0;
  set_loss(1);
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  lane_ab.mon.allow_cut = 1;
  #0.7;
  assert_reset(0, 0);
  wait_lclk(64);
  @(posedge aclk_a);
  #0.3;
  release_reset(0, 0);
  do begin
    read_reg(1, CD_LINK_STS, value);
    waited++;
  end while (value[3:1] != CD_LST_DOWN && waited < 1000);
  if (value[3:1] != CD_LST_DOWN) tb_error("die B not DOWN after die A's link reset");
  die_b.axi.wait_idle(20000, ok);
  if (!ok) tb_error("die B transactions not completed after the link loss");
  axi_ab.xmon_clear();
  axi_ba.xmon_clear();
  lane_ab.mon.allow_cut = 0;
  bring_up(WIDTH_X16 | SPARE_EN | XMON_EN, ok);
  if (!ok) return;
  wait_lclk(3000);
  set_loss(0);
endtask

// cd_axm answers exclusives (XMON_EN set on both dies)
task automatic test_axi_exclusive_xmon();
  bit ok;
  int unsigned slverr_before;
  reset_both();
  die_a.mem_xmon = 1'b1;
  die_b.mem_xmon = 1'b1;
  axi_ab.xmon = 1;
  axi_ba.xmon = 1;
  bring_up(WIDTH_X16 | SPARE_EN | XMON_EN, ok);
  if (!ok) return;
  for (int d = 0; d < 2; d++) begin
    exclusive_directed(d);

    // A reservation over two lines covers a write to either
    exclusive_read_settle(d, 8'd6, 3, 1);
    exclusive_write_expect(d, 8'd6, 4, 0, 1, "inside a two-line reservation");

    // Eight IDs hold reservations, and a ninth replaces the oldest
    for (int k = 0; k < 9; k++) exclusive_read_settle(d, 8'(10 + k), 10 + k, 0);
    exclusive_write_expect(d, 8'd10, 10, 0, 0, "oldest of eight after a ninth ID");
    exclusive_write_expect(d, 8'd11, 11, 0, 1, "second oldest after a ninth ID");
    exclusive_write_expect(d, 8'd18, 18, 0, 1, "ninth ID");
  end

  // A retrain between read and write keeps the reservation
  exclusive_read_settle(0, 8'd4, 5, 0);
  exclusive_read_settle(1, 8'd4, 5, 0);
  retrain_now(ok);
  if (!ok) return;
  exclusive_write_expect(0, 8'd4, 5, 0, 1, "across a retrain");
  exclusive_write_expect(1, 8'd4, 5, 0, 1, "across a retrain");

  // Link loss clears every reservation; B has an exclusive read outstanding at A's slow memory
  exclusive_read_settle(0, 8'd5, 6, 0);
  exclusive_read_settle(1, 8'd5, 6, 0);
  die_a.mem.read_latency = 6000;
  slverr_before = axi_ba.slverr_reads;
  exclusive_access(1, 0, 8'd8, 7, 0);
  wait_lclk(1000);
  link_loss_a(ok);
  if (!ok) return;
  die_a.mem.read_latency = 4;
  if (axi_ba.slverr_reads == slverr_before)
    tb_error("the exclusive read outstanding at the link loss did not complete with SLVERR");
  exclusive_write_expect(0, 8'd5, 6, 0, 0, "after a link loss");
  exclusive_write_expect(1, 8'd5, 6, 0, 0, "after a link loss");
  exclusive_write_expect(1, 8'd8, 7, 0, 0, "after a read cut by the link loss");
  for (int d = 0; d < 2; d++) begin
    exclusive_read_settle(d, 8'd5, 6, 0);
    exclusive_write_expect(d, 8'd5, 6, 0, 1, "new pair after a link loss");
    exclusive_readback(d, 20, 20);
  end
  $display("RESULT axi_exclusive_xmon exokay_writes=%0d/%0d failed_writes=%0d/%0d exokay_reads=%0d/%0d slverr_reads=%0d",
           axi_ab.exclusive_write_okay, axi_ba.exclusive_write_okay, axi_ab.exclusive_write_failed,
           axi_ba.exclusive_write_failed, axi_ab.exclusive_read_okay, axi_ba.exclusive_read_okay,
           axi_ba.slverr_reads - slverr_before);
  if (axi_ab.exclusive_write_okay == 0 || axi_ab.exclusive_write_failed == 0 ||
      axi_ba.exclusive_write_okay == 0 || axi_ba.exclusive_write_failed == 0 ||
      axi_ab.exclusive_read_okay == 0 || axi_ba.exclusive_read_okay == 0)
    tb_error("an exclusive outcome was never seen in one direction");
endtask

// Throughput and latency
task automatic test_pair_stream();
  bit  ok;
  int  packets = 64;
  real pct_ab;
  real pct_ba;
  // Parity takes slot 14 with FEC on, which lowers the ceiling to 86.2 percent
  int target = fec_on() ? STREAM_TARGET_FEC_PCT : STREAM_TARGET_PCT;
  string extra = fec_on() ? $sformatf("%s ceiling=%0.1f", fec_fields(), stream_ceiling_pct()) : "";
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int n = 0; n < packets; n++) begin
    die_a.stream_src.stream_send(8'(n % 4), 8'(n % 3), 8'h5A, 4096);
    die_b.stream_src.stream_send(8'(n % 4), 8'(n % 3), 8'hA5, 4096);
  end
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  pct_ab = stream_payload_pct(1);
  pct_ba = stream_payload_pct(0);
  $display("RESULT pair_stream_x16 payload_pct=%0.1f target=%0d direction=A->B%s", pct_ab, target,
           extra);
  $display("RESULT pair_stream_x16 payload_pct=%0.1f target=%0d direction=B->A%s", pct_ba, target,
           extra);
  if (pct_ab < real'(target) || pct_ba < real'(target))
    tb_error($sformatf("stream payload below %0d percent of line rate", target));
endtask

// A 4 KiB packet is 4,096 bytes in 260 slots, and a flit carries its slots in 256 wire bytes
function automatic real stream_ceiling_pct();
  return 100.0 * real'(flit_slots() * 16) / 256.0 * 4096.0 / (260.0 * 16.0);
endfunction

task automatic test_wr_throughput();
  bit ok;
  int writes = 192;
  longint unsigned first;
  longint unsigned last;
  longint unsigned beats;
  real pct;
  reset_both();
  bring_up(link_config(), ok);
  if (!ok) return;
  for (int n = 0; n < writes; n++)
    die_a.axi.axi_write(8'(n % 8), REGION_STREAM + 48'(n * 1024), 15, 6, BURST_INCR);
  first = 0;
  beats = 0;
  fork
    begin
      while (beats < longint'(writes) * 16) begin
        @(posedge lclk);
        if (die_b.m_axi_wvalid === 1'b1 && die_b.m_axi_wready === 1'b1) begin
          if (beats == 0) first = lclk_cycle;
          beats++;
          last = lclk_cycle;
        end
      end
    end
    begin
      wait_lclk(DRAIN_CYCLES);
    end
  join_any
  disable fork;
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  pct = percent(real'(beats) * 64.0, real'(last - first + 1) * 64.0);
  $display("RESULT wr_throughput payload_pct=%0.1f target=88 wpol=%0d", pct, $test$plusargs("WPOL"));
  if (pct < 88.0) tb_error("1 KiB write payload below 88 percent of line rate");
endtask

// Single reads after idle gaps, some longer than the width policy's window
task automatic test_ar_latency();
  bit ok;
  logic [31:0] power;
  logic [31:0] window;
  int gaps[6] = '{40, 200, 600, 1100, 2500, 4000};
  longint worst;
  int target = fec_on() ? AR_LATENCY_TARGET_FEC : AR_LATENCY_TARGET;
  reset_both();

  // STANDBY off, so the link stays ACTIVE while idle; the width policy keeps its defaults
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[2] = 1'b0;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
  die_a.apb.apb_read(CD_WPOL_CFG, window);
  bring_up(link_config(), ok);
  if (!ok) return;
  wait_lclk(3000);
  foreach (gaps[g]) begin
    for (int n = 0; n < 3; n++) begin
      die_a.axi.axi_read(8'(n), REGION_BASIC + 48'(n * 64), 0, 6, BURST_INCR);
      die_a.axi.wait_idle(5000, ok);
      if (!ok) begin
        tb_error("read did not complete on an idle link");
        return;
      end
      wait_lclk(gaps[g]);
    end
  end
  worst = axi_ab.ar_latency_max - lane_delay;
  $display("RESULT ar_latency wpol=%0d min=%0d mean=%0.1f max=%0d target=%0d phy_delay=%0d window=%0d gaps=40..4000 reads=%0d%s",
           $test$plusargs("WPOL"), axi_ab.ar_latency_min - lane_delay,
           real'(axi_ab.ar_latency_sum) / real'(axi_ab.ar_latency_count) - lane_delay, worst,
           target, lane_delay, window[15:0], axi_ab.ar_latency_count, fec_fields());
  if (worst > target)
    tb_error($sformatf("AR latency beyond the PHY delay exceeds %0d cycles", target));
endtask

// The 85 percent target holds at x16 with the width policy off; +WPOL and +WIDTH=8 only print
task automatic test_rd_throughput();
  bit ok;
  logic [31:0] power;
  longint round_trip;
  int latency;
  int width = 16;
  bit wpol = $test$plusargs("WPOL");
  bit target_row;
  int unsigned checked_before;
  real pct;
  real short_pct;
  real rt_mean;
  longint rt_max;
  int rt_reads;
  real outstanding;
  logic [31:0] retry_cfg;
  int first_logged;
  int logged;
  int unsigned control_first;
  int causes[CAUSES];
  string cause_text = "";
  int control_total = 0;
  void'($value$plusargs("WIDTH=%d", width));
  target_row = width == 16 && !wpol;
  reset_both();
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[2] = 1'b0;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
  bring_up((width == 8 ? WIDTH_X8 : width == 4 ? WIDTH_X4 : WIDTH_X16) | SPARE_EN |
               (wpol ? WPOL_EN : 32'h0), ok);
  if (!ok) return;
  flit_logs_on();

  // Far memory latency for an idle round trip of 130 cycles at s_axi
  latency = 1;
  for (int attempt = 0; attempt < 3; attempt++) begin
    die_b.mem.read_latency = latency;
    wait_lclk(500);
    idle_read_round_trip(round_trip);
    die_a.axi.wait_idle(5000, ok);
    if (round_trip == 130) break;
    latency += 130 - int'(round_trip);
    if (latency < 1) latency = 1;
  end
  $display("RESULT rd_throughput idle_round_trip=%0d far_latency=%0d", round_trip, latency);
  if (round_trip != 130 && target_row) tb_error("could not set the idle read round trip to 130 cycles");

  checked_before = axi_ab.reads_data_checked;
  die_b.apb.apb_read(CD_RTX_CFG, retry_cfg);
  read_lanes_mark(0);
  first_logged = lane_ba.mon.flit_log.size();
  control_first = lane_ba.mon.control_flits;
  fork
    measure_reads(2048, pct);
    loaded_round_trip(2048, rt_mean, rt_max, rt_reads, outstanding);
  join
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  read_lanes_mark(1);
  logged = lane_ba.mon.flit_log.size();
  control_first = lane_ba.mon.control_flits - control_first;
  die_b.mem.read_latency = 4;
  measure_reads(1024, short_pct);
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  if (axi_ab.reads_data_checked - checked_before != 3072)
    tb_error($sformatf("%0d of 3072 reads checked against the reference memory",
                       axi_ab.reads_data_checked - checked_before));
  if (target_row) begin
    $display("RESULT rd_throughput read_pct=%0.1f target=85 gbyte_per_s=%0.2f round_trip_cycles=%0d outstanding=128",
             pct, pct * 64.0 * 0.48 / 100.0, round_trip);
    $display("RESULT rd_throughput read_pct=%0.1f far_latency=4", short_pct);
    if (pct < 85.0) tb_error("64-byte read bandwidth below 85 percent of line rate");
  end else begin
    $display("RESULT rd_throughput read_pct=%0.1f width=x%0d wpol=%0d target=none round_trip_cycles=%0d outstanding=128",
             pct, width, wpol, round_trip);
    $display("RESULT rd_throughput read_pct=%0.1f width=x%0d wpol=%0d far_latency=4", short_pct,
             width, wpol);
  end
  print_read_lanes(rt_mean, rt_max, rt_reads);
  $display("RESULT rd_throughput reads_outstanding_mean=%0.1f at A's s_axi", outstanding);

  // B to A control flits of the measured reads by cause, none left out
  control_causes(first_logged, logged, int'(retry_cfg[23:16]), causes);
  for (int c = 0; c < CAUSES; c++) begin
    cause_text = {cause_text, $sformatf(" %s=%0d", cause_name(c), causes[c])};
    control_total += causes[c];
  end
  $display("RESULT rd_throughput control_flits_b_to_a=%0d%s", control_total, cause_text);
  if (control_total != int'(control_first))
    tb_error($sformatf("%0d control flits classified, the monitor counted %0d", control_total,
                       control_first));

  check_starved_answers("rd_throughput", 0, 0);
  check_starved_answers("rd_throughput", 1, 0);
  lane_ab.mon.keep_log = 0;
  lane_ba.mon.keep_log = 0;
endtask

// Credit loop on an idle link, then the rows held by the stream class under load
task automatic test_credit_loop();
  bit ok;
  logic [31:0] power;
  longint loop_max = 0;
  longint loop_sum = 0;
  int samples = 0;
  int peak_rows = 0;
  int granted_rows;
  int target = fec_on() ? CREDIT_LOOP_TARGET_FEC : CREDIT_LOOP_TARGET;
  reset_both();
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[2] = 1'b0;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  wait_lclk(500);

  // From the last beat of a 4 KiB packet at B's m_axis, which frees its last row (260 slots are
  // exactly 65 rows), to the end of the last flit with a new ST credit arriving at A's lanes
  for (int n = 0; n < 8; n++) begin
    int unsigned packets = die_b.stream_sink.packets;
    longint freed;
    longint arrival;
    int waited = 0;
    die_a.stream_src.stream_send(8'd3, 8'd1, 8'd0, 4096);
    while (die_b.stream_sink.packets == packets && waited < 8000) begin
      wait_lclk(1);
      waited++;
    end
    if (die_b.stream_sink.packets == packets) begin
      tb_error("a 4 KiB packet did not arrive within 8000 cycles");
      return;
    end
    freed = longint'(lane_ba.mon.cycle) - 1;
    wait_lclk(600);
    arrival = longint'(lane_ba.mon.credit_cycle[3]) + lane_delay + 4;
    loop_sum += arrival - freed;
    if (arrival - freed > loop_max) loop_max = arrival - freed;
    samples++;
  end

  // Rows granted to the stream class beyond those its far consumer has freed
  for (int n = 0; n < 32; n++) die_a.stream_src.stream_send(8'd3, 8'd1, 8'd0, 4096);
  granted_rows = 0;
  fork
    begin
      int base_credit = int'(lane_ba.mon.credit[3]);
      longint unsigned base_beats = die_b.stream_sink.beats;
      int granted = 0;
      logic [7:0] last_credit = lane_ba.mon.credit[3];
      forever begin
        int freed;
        int held;
        @(posedge lclk);
        granted += int'(8'(lane_ba.mon.credit[3] - last_credit));
        last_credit = lane_ba.mon.credit[3];
        // 1 KiB segments of 16 beats are 65 slots each
        freed = int'((die_b.stream_sink.beats - base_beats) / 16) * 65 / 4;
        held = granted - freed;
        if (held > peak_rows) peak_rows = held;
      end
    end
    begin
      drain(DRAIN_CYCLES, ok);
    end
  join_any
  disable fork;
  $display(
      "RESULT credit_loop loop_cycles_mean=%0.1f loop_cycles_max=%0d target=%0d peak_rows_held=%0d class=ST%s",
      real'(loop_sum) / real'(samples), loop_max, target, peak_rows, fec_fields());
  if (loop_max > target)
    tb_error($sformatf("credit loop on an idle x16 link longer than %0d cycles", target));
endtask

// Random traffic of every kind both ways, with backpressure on every ready
task automatic test_random_mixed();
  bit ok;
  reset_both();
  bring_up(link_config(), ok);
  if (!ok) return;
  die_a.axi.valid_gap_pct = 20;
  die_b.axi.valid_gap_pct = 20;
  die_a.axi.bready_pct = 70;
  die_b.axi.bready_pct = 70;
  die_a.axi.rready_pct = 70;
  die_b.axi.rready_pct = 70;
  die_a.axi.partial_strobe_pct = 25;
  die_b.axi.partial_strobe_pct = 25;
  die_a.mem.awready_pct = 70;
  die_b.mem.awready_pct = 70;
  die_a.mem.wready_pct = 70;
  die_b.mem.wready_pct = 70;
  die_a.mem.arready_pct = 70;
  die_b.mem.arready_pct = 70;
  die_a.mem.r_gap_pct = 20;
  die_b.mem.r_gap_pct = 20;
  die_a.mem.b_gap_pct = 20;
  die_b.mem.b_gap_pct = 20;
  die_a.mem.ruser_per_beat = 1;
  die_b.mem.ruser_per_beat = 1;
  die_a.mem.buser_random = 1;
  die_b.mem.buser_random = 1;
  die_a.axi.wuser_change_pct = 10;
  die_b.axi.wuser_change_pct = 10;
  die_a.mem.read_latency = 30;
  die_b.mem.read_latency = 60;
  die_a.stream_src.valid_gap_pct = 20;
  die_b.stream_src.valid_gap_pct = 20;
  die_a.stream_src.sparse_pct = 20;
  die_b.stream_src.sparse_pct = 20;
  die_a.stream_sink.tready_pct = 70;
  die_b.stream_sink.tready_pct = 70;
  die_a.flit_src.valid_gap_pct = 30;
  die_b.flit_src.valid_gap_pct = 30;
  die_a.flit_sink.ready_pct = 70;
  die_b.flit_sink.ready_pct = 70;
  for (int round = 0; round < 4; round++) begin
    random_axi(1, 40, REGION_RANDOM, 1 << 20, 40, 64);
    random_axi(0, 40, REGION_RANDOM + 48'h100_0000, 1 << 20, 40, 64);
    die_a.stream_src.stream_send_mixed(3, 3, 2000);
    die_b.stream_src.stream_send_mixed(3, 3, 2000);
    die_a.flit_src.flit_send(6);
    die_b.flit_src.flit_send(6);
    wait_lclk(2000);
  end

  // AxUSER, AxQOS, AxREGION, AxCACHE, AxPROT and AxLOCK at the far port, WUSER per beat, BUSER
  // and RUSER back at s_axi, each against the reference; every field must have varied
  drain(DRAIN_CYCLES, ok);
  $display("RESULT random_mixed side_fields requests=%0d/%0d w_beats=%0d/%0d b=%0d/%0d r_beats=%0d/%0d",
           axi_ab.side_fields_checked, axi_ba.side_fields_checked, axi_ab.w_user_checked,
           axi_ba.w_user_checked, axi_ab.b_user_checked, axi_ba.b_user_checked,
           axi_ab.r_user_checked, axi_ba.r_user_checked);
  $display("RESULT random_mixed distinct A->B %s", axi_ab.side_field_summary());
  $display("RESULT random_mixed distinct B->A %s", axi_ba.side_field_summary());
  if (!axi_ab.side_fields_varied() || !axi_ba.side_fields_varied())
    tb_error("a side field kept one value, so its check shows nothing");
endtask

// RREADY low at A while 64 writes complete, or BREADY low while reads complete
task automatic test_ready_block(input bit block_r);
  bit ok;
  int waited = 0;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  if (block_r) begin
    die_a.axi.hold_rready = 1;
    for (int n = 0; n < 64; n++)
    die_a.axi.axi_read(8'(n % 4), REGION_RANDOM + 48'(n * 1024), 15, 6, BURST_INCR);
    wait_lclk(500);
    for (int n = 0; n < 64; n++)
    die_a.axi.axi_write(8'(n % 4), REGION_BASIC + 48'(n * 256), 3, 6, BURST_INCR);
    while (die_a.axi.writes_done < 64 && waited < 40000) begin
      wait_lclk(10);
      waited += 10;
    end
    if (die_a.axi.writes_done < 64)
      tb_error($sformatf(
               "only %0d of 64 B responses arrived with RREADY held low", die_a.axi.writes_done));
    die_a.axi.hold_rready = 0;
  end else begin
    die_a.axi.hold_bready = 1;
    for (int n = 0; n < 64; n++)
    die_a.axi.axi_write(8'(n % 4), REGION_BASIC + 48'(n * 1024), 15, 6, BURST_INCR);
    wait_lclk(500);
    for (int n = 0; n < 64; n++)
    die_a.axi.axi_read(8'(n % 4), REGION_RANDOM + 48'(n * 256), 3, 6, BURST_INCR);
    while (die_a.axi.reads_done < 64 && waited < 40000) begin
      wait_lclk(10);
      waited += 10;
    end
    if (die_a.axi.reads_done < 64)
      tb_error($sformatf("only %0d of 64 reads completed with BREADY held low", die_a.axi.reads_done
               ));
    die_a.axi.hold_bready = 0;
  end
endtask

// Payload delivered at one die's m_axis from its next beat until `beats` more have arrived
task automatic measure_stream(input bit at_b, input int beats, input int max_cycles,
                              output real pct);
  longint unsigned first = 0;
  longint unsigned last = 0;
  longint unsigned bytes = 0;
  int seen = 0;
  int waited = 0;
  while (seen < beats && waited < max_cycles) begin
    @(posedge lclk);
    waited++;
    if (at_b ? (die_b.m_axis_tvalid === 1'b1 && die_b.m_axis_tready === 1'b1)
             : (die_a.m_axis_tvalid === 1'b1 && die_a.m_axis_tready === 1'b1)) begin
      if (seen == 0) first = lclk_cycle;
      seen++;
      bytes += at_b ? $countones(die_b.m_axis_tkeep) : $countones(die_a.m_axis_tkeep);
      last = lclk_cycle;
    end
  end
  if (seen < beats)
    tb_error($sformatf(
             "only %0d of %0d stream beats arrived at die %s", seen, beats, at_b ? "B" : "A"));
  pct = seen > 1 ? percent(real'(bytes), real'(last - first + 1) * 64.0) : 0.0;
endtask

task automatic stream_both_ways(input int packets, output real pct_ab, output real pct_ba);
  for (int n = 0; n < packets; n++) begin
    die_a.stream_src.stream_send(8'(n % 4), 8'(n % 3), 8'h11, 4096);
    die_b.stream_src.stream_send(8'(n % 4), 8'(n % 3), 8'h22, 4096);
  end
  fork
    measure_stream(1, packets * 64, 40 * packets * 64 + 20000, pct_ab);
    measure_stream(0, packets * 64, 40 * packets * 64 + 20000, pct_ba);
  join
endtask

// Flit errors on both directions against the same traffic without them
// 480 packets make about 8,300 flits each way, so 1e-3 damages about eight in each direction
task automatic test_retry_fer();
  bit  ok;
  int  packets = 480;
  real clean_ab;
  real clean_ba;
  real noisy_ab;
  real noisy_ba;
  real goodput;
  void'($value$plusargs("PACKETS=%d", packets));
  watchdog_cycles = 200000 + longint'(packets) * 64 * 8;
  reset_both();
  bring_up(link_config(), ok);
  if (!ok) return;
  stream_both_ways(packets, clean_ab, clean_ba);
  lane_ab.mon.fer = fer;
  lane_ba.mon.fer = fer;
  stream_both_ways(packets, noisy_ab, noisy_ba);
  drain(DRAIN_CYCLES, ok);
  lane_ab.mon.fer = 0.0;
  lane_ba.mon.fer = 0.0;
  goodput = percent(noisy_ab + noisy_ba, clean_ab + clean_ba);
  $display(
      "RESULT retry_fer goodput_pct=%0.1f target=90 fer=%g clean_pct=%0.1f/%0.1f noisy_pct=%0.1f/%0.1f",
      goodput, fer, clean_ab, clean_ba, noisy_ab, noisy_ba);
  $display("RESULT retry_fer replays=%0d/%0d corrupted_flits=%0d/%0d naks=%0d/%0d",
           lane_ab.mon.replays, lane_ba.mon.replays, lane_ab.mon.flits_corrupted,
           lane_ba.mon.flits_corrupted, lane_ab.mon.naks, lane_ba.mon.naks);
  wait_lclk(500);
  verify_retry_counters();

  if (fer > 0.0 && (lane_ab.mon.flits_corrupted == 0 || lane_ba.mon.flits_corrupted == 0))
    tb_error("no flit was damaged in one direction, so the goodput figure measures nothing");

  // The goodput target is set at a flit error rate of 1e-3
  if (fer <= 1.0e-3 && goodput < 90.0)
    tb_error("goodput under flit errors below 90 percent of the error-free figure");
endtask

// Physical transmit lane FAIL_LANE of die A dies under traffic; the link must keep x16 on a spare
task automatic test_lane_repair();
  bit ok;
  logic [31:0] status;
  logic [31:0] lanes;
  logic [31:0] retrains;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int n = 0; n < 24; n++) begin
    die_a.stream_src.stream_send(8'(n % 4), 8'd1, 8'd0, 4096);
    die_b.stream_src.stream_send(8'(n % 4), 8'd1, 8'd0, 4096);
  end
  random_axi(1, 40, REGION_RANDOM, 1 << 20, 40, 31);
  random_axi(0, 40, REGION_RANDOM + 48'h100_0000, 1 << 20, 40, 31);
  wait_lclk(1500);
  lane_ab.fail_lane = fail_lane;
  lane_ab.fail_cycle = longint'(lane_ab.cycle) + 1;
  lane_ab.fail_garbage = 1;
  tb_note($sformatf("A transmit lane %0d fails", fail_lane));
  drain(DRAIN_CYCLES * 2, ok);
  if (!ok) return;
  die_b.apb.apb_read(CD_LINK_STS, status);
  check_link_status("B", status, 0, 0);
  die_a.apb.apb_read(CD_RETRAINS, retrains);
  die_b.apb.apb_read(CD_LANE_STS, lanes);
  if (lanes[fail_lane] !== 1'b0)
    tb_error($sformatf("die B CD_LANE_STS %h still shows the dead lane %0d", lanes, fail_lane));
  $display("RESULT lane_repair fail_lane=%0d rx_width=%0d retrains_a=%0d lane_sts_b=%h%s", fail_lane,
           status[7:6] == 0 ? 16 : status[7:6] == 1 ? 8 : 4, retrains, lanes, fec_fields());
  // The mode is kept through a retrain
  if (fec_on()) check_fec_mode("after the lane repair");
endtask

// Transmitter power state of a die from its lane 0 acknowledge
function automatic int tx_power_state(bit die_is_b);
  int physical = die_is_b ? lane_ba.mon.logical_to_physical[0] : lane_ab.mon.logical_to_physical[0];
  return die_is_b ? int'(b_pwr_ack[2*physical+:2]) : int'(a_pwr_ack[2*physical+:2]);
endfunction

// One 4 KiB burst from a die; returns the latency of its first beat at the far sink
task automatic timed_burst(input bit from_b, output longint latency, output int state_at_send);
  int index = from_b ? stream_ba.latency_log.size() : stream_ab.latency_log.size();
  int waited = 0;
  state_at_send = tx_power_state(from_b);
  if (from_b) die_b.stream_src.stream_send(8'd7, 8'd0, 8'd0, 4096);
  else die_a.stream_src.stream_send(8'd7, 8'd0, 8'd0, 4096);
  while ((from_b ? stream_ba.latency_log.size() : stream_ab.latency_log.size()) <= index &&
         waited < 20000) begin
    wait_lclk(1);
    waited++;
  end
  if (waited >= 20000) begin
    tb_error("burst never arrived");
    latency = -1;
    return;
  end
  latency = longint'(from_b ? stream_ba.latency_log[index] : stream_ab.latency_log[index]);
endtask

// One single-beat packet with TLAST from A; latency of its beat at B's m_axis
task automatic timed_beat(output longint latency);
  int index = stream_ab.latency_log.size();
  int waited = 0;
  die_a.stream_src.stream_send(8'd8, 8'd0, 8'd0, 64);
  while (stream_ab.latency_log.size() <= index && waited < 20000) begin
    wait_lclk(1);
    waited++;
  end
  if (waited >= 20000) begin
    tb_error("single-beat packet never arrived");
    latency = -1;
    return;
  end
  latency = longint'(stream_ab.latency_log[index]);
endtask

// One AR from A; cycles from its acceptance at s_axi to its issue at B's m_axi
task automatic timed_read(output longint latency);
  longint unsigned accepted = 0;
  int waited = 0;
  bit done;
  die_a.axi.axi_read(8'd6, REGION_BASIC, 0, 6, BURST_INCR);
  while (waited < 20000) begin
    @(posedge lclk);
    waited++;
    if (accepted == 0 && die_a.s_axi_arvalid === 1'b1 && die_a.s_axi_arready === 1'b1)
      accepted = lclk_cycle;
    if (accepted != 0 && die_b.m_axi_arvalid === 1'b1) break;
  end
  if (waited >= 20000) begin
    tb_error("single AR never reached the far port");
    latency = -1;
    return;
  end
  latency = longint'(lclk_cycle - accepted);
  die_a.axi.wait_idle(5000, done);
  if (!done) tb_error("single read not answered");
endtask

// Bursty traffic at LOAD percent: residency per power state and the latency each wake adds
task automatic test_pm_residency();
  bit ok;
  logic [31:0] power;
  longint baseline = -1;
  longint latency;
  longint worst_added = -1000;
  longint beat_baseline = -1;
  longint ar_baseline = -1;
  longint exposed_worst = -1000;
  int exposed_wakes = 0;
  int state;
  int bursts = 24;
  int period;
  int wakes = 0;
  longint unsigned residency[2][4];
  longint unsigned total = 0;
  real deep_pct[2];
  logic [31:0] register_res[4];
  bit counting = 1;
  void'($value$plusargs("BURSTS=%d", bursts));
  period = 64 * 100 / (load_pct > 0 ? load_pct : 1);
  watchdog_cycles = 100000 + longint'(bursts) * period * 2;
  reset_both();

  // Baseline on an awake link: idle timer at its largest
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[31:16] = 16'hFFFF;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int n = 0; n < 4; n++) begin
    wait_lclk(500);
    timed_burst(0, latency, state);
    if (baseline < 0 || latency < baseline) baseline = latency;
  end
  tb_note($sformatf("first-beat latency on an awake link: %0d cycles", baseline));
  for (int n = 0; n < 4; n++) begin
    wait_lclk(500);
    timed_beat(latency);
    if (beat_baseline < 0 || latency < beat_baseline) beat_baseline = latency;
    wait_lclk(500);
    timed_read(latency);
    if (ar_baseline < 0 || latency < ar_baseline) ar_baseline = latency;
  end
  tb_note($sformatf("single beat %0d and AR %0d cycles on an awake link", beat_baseline, ar_baseline
          ));

  // Idle timer back to its reset value; it is a power timer, so it may change while ACTIVE
  power[31:16] = 16'h0010;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
  wait_lclk(500);
  for (int d = 0; d < 2; d++) for (int s = 0; s < 4; s++) residency[d][s] = 0;
  fork
    begin
      while (counting) begin
        @(posedge lclk);
        residency[0][tx_power_state(0)]++;
        residency[1][tx_power_state(1)]++;
        total++;
      end
    end
  join_none
  for (int n = 0; n < bursts; n++) begin
    wait_lclk(period / 2 + $urandom % period);
    fork
      begin
        longint a_latency;
        int a_state;
        timed_burst(0, a_latency, a_state);
        if (a_state == 1) begin
          longint added = a_latency - baseline - wake_cycles;
          wakes++;
          $display("RESULT pm_residency wake %0d added_cycles=%0d latency=%0d", wakes, added,
                   a_latency);
          if (added > worst_added) worst_added = added;
        end
      end
      begin
        wait_lclk($urandom % (period / 2));
        if ($urandom % 2) die_b.stream_src.stream_send(8'd9, 8'd0, 8'd0, 4096);
      end
    join
  end
  wait_lclk(period);
  counting = 0;

  // Exposed wake: one beat or one AR into an idle transmitter in STANDBY
  for (int n = 0; n < 8; n++) begin
    int waited = 0;
    longint added;
    while (tx_power_state(0) != 1 && waited < 4000) begin
      wait_lclk(1);
      waited++;
    end
    if (tx_power_state(0) != 1) begin
      tb_error("die A transmitter did not return to STANDBY");
      break;
    end
    wait_lclk(20 + $urandom % 100);
    if (n % 2 == 0) begin
      timed_beat(latency);
      added = latency - beat_baseline - wake_cycles;
    end else begin
      timed_read(latency);
      added = latency - ar_baseline - wake_cycles;
    end
    exposed_wakes++;
    if (added > exposed_worst) exposed_worst = added;
    $display("RESULT pm_residency exposed_wake %0d kind=%s added_cycles=%0d latency=%0d",
             exposed_wakes, n % 2 ? "ar" : "beat", added, latency);
  end
  for (int d = 0; d < 2; d++)
    deep_pct[d] = percent(real'(residency[d][1] + residency[d][2] + residency[d][3]), real'(total));
  for (int s = 0; s < 4; s++) die_a.apb.apb_read(CD_RES0 + 12'(4 * s), register_res[s]);
  $display("RESULT pm_residency load=%0d standby_or_deeper_pct=%0.1f/%0.1f target=80%s", load_pct,
           deep_pct[0], deep_pct[1], fec_on() ? $sformatf("%s ber=%g", fec_fields(), ber) : "");
  $display("RESULT pm_residency cycles_a active=%0d standby=%0d sleep=%0d off=%0d",
           residency[0][0], residency[0][1], residency[0][2], residency[0][3]);
  $display("RESULT pm_residency cycles_b active=%0d standby=%0d sleep=%0d off=%0d",
           residency[1][0], residency[1][1], residency[1][2], residency[1][3]);
  $display("RESULT pm_residency wake_added_max=%0d target=16 wakes=%0d phy_wake=%0d baseline=%0d",
           worst_added, wakes, wake_cycles, baseline);
  $display("RESULT pm_residency cd_res_a=%0d/%0d/%0d/%0d", register_res[0], register_res[1],
           register_res[2], register_res[3]);
  $display("RESULT pm_residency exposed_wake_max=%0d target=16 wakes=%0d baseline_beat=%0d baseline_ar=%0d",
           exposed_worst, exposed_wakes, beat_baseline, ar_baseline);
  // The targets are stated at 5 percent load, with FEC on or off; other loads only print their
  // figures
  if (load_pct == 5) begin
    if (deep_pct[0] < 80.0 || deep_pct[1] < 80.0) tb_error("STANDBY residency below 80 percent");
    if (wakes == 0) tb_error("no burst started from STANDBY");
    if (worst_added > 16)
      tb_error("a wake added more than 16 cycles beyond the PHY wake time");
    if (exposed_worst > 16)
      tb_error("an exposed wake added more than 16 cycles beyond the PHY wake time");
  end
endtask

task automatic set_loss(input bit allowed);
  axi_ab.allow_loss = allowed;
  axi_ba.allow_loss = allowed;
  stream_ab.allow_loss = allowed;
  stream_ba.allow_loss = allowed;
  flit_ab.allow_loss = allowed;
  flit_ba.allow_loss = allowed;
  if (!allowed) begin
    stream_ab.forgive_before = stream_ab.cycle;
    stream_ba.forgive_before = stream_ba.cycle;
    flit_ab.forgive_before   = flit_ab.cycle;
    flit_ba.forgive_before   = flit_ba.cycle;
  end
endtask

task automatic start_mixed_traffic(input int axi_count, input int packets, input int flits);
  random_axi(1, axi_count, REGION_RANDOM, 1 << 20, 40, 31);
  random_axi(0, axi_count, REGION_RANDOM + 48'h100_0000, 1 << 20, 40, 31);
  for (int n = 0; n < packets; n++) begin
    die_a.stream_src.stream_send(8'(n % 3), 8'd4, 8'd0, 64 + $urandom % 4000);
    die_b.stream_src.stream_send(8'(n % 3), 8'd5, 8'd0, 64 + $urandom % 4000);
  end
  die_a.flit_src.flit_send(flits);
  die_b.flit_src.flit_send(flits);
endtask

// A stream source that stops mid-packet: what it sent must still arrive
task automatic test_stream_pause();
  bit ok;
  logic [31:0] flush;
  int waited = 0;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  die_a.apb.apb_read(CD_CRD_CFG, flush);
  die_a.stream_src.pause_after_beat = 5;
  die_a.stream_src.pause_cycles = 4000;
  die_a.stream_src.stream_send(8'd2, 8'd3, 8'd4, 4096);
  while (die_a.stream_src.beats_sent < 5) wait_lclk(1);
  while (stream_ab.beats_checked < 5 && waited < 1000) begin
    wait_lclk(1);
    waited++;
  end
  $display("RESULT stream_pause beats_before_pause=5 arrived=%0d after_cycles=%0d st_flush=%0d",
           stream_ab.beats_checked, waited, flush[23:16]);
  if (stream_ab.beats_checked < 5)
    tb_error("beats sent before the pause did not arrive while the source waited");
endtask

// One-way traffic: the return direction carries only ACK control flits
task automatic test_ack_only();
  bit ok;
  logic [31:0] timeouts;
  logic [31:0] replays;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int n = 0; n < 16; n++) die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 4096);
  drain(DRAIN_CYCLES, ok);
  wait_lclk(1000);
  die_a.apb.apb_read(CD_TIMEOUTS, timeouts);
  die_a.apb.apb_read(CD_REPLAYS, replays);
  $display("RESULT ack_only control_flits_b=%0d data_flits_b=%0d timeouts_a=%0d replays_a=%0d",
           lane_ba.mon.control_flits, lane_ba.mon.data_flits, timeouts, replays);
  if (lane_ba.mon.control_flits == 0) tb_error("no control flit carried the ACKs back");
  if (timeouts != 0 || replays != 0 || lane_ab.mon.replays != 0)
    tb_error("ACK-only return traffic caused replays or timeouts");
endtask

// The last credit update of a burst is corrupted; the next burst must still get its credits
task automatic test_credit_update_lost();
  bit ok;
  int waited = 0;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int n = 0; n < 6; n++) die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 4096);
  while (stream_ab.beats_checked < 6 * 64 && waited < 20000) begin
    wait_lclk(1);
    waited++;
  end
  lane_ba.mon.corrupt_kind = 2;
  waited = 0;
  while (lane_ba.mon.corrupt_kind != 0 && waited < 5000) begin
    wait_lclk(1);
    waited++;
  end
  if (lane_ba.mon.corrupt_kind != 0) begin
    lane_ba.mon.corrupt_kind = 0;
    tb_error("no control flit with credits followed the burst");
  end
  wait_lclk(2000);
  for (int n = 0; n < 6; n++) die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 4096);
endtask

// Flit errors heavy enough that replays run across the sequence wrap
task automatic test_seq_wrap_replay();
  bit  ok;
  real pct_ab;
  real pct_ba;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  lane_ab.mon.fer = 2.0e-2;
  lane_ba.mon.fer = 2.0e-2;
  for (
      int round = 0;
      round < 6 && !(lane_ab.mon.replay_wrapped && lane_ba.mon.replay_wrapped);
      round++
  )
    stream_both_ways(24, pct_ab, pct_ba);
  lane_ab.mon.fer = 0.0;
  lane_ba.mon.fer = 0.0;
  $display("RESULT seq_wrap_replay replays=%0d/%0d wrapped=%0d/%0d", lane_ab.mon.replays,
           lane_ba.mon.replays, lane_ab.mon.replay_wrapped, lane_ba.mon.replay_wrapped);
  if (!lane_ab.mon.replay_wrapped && !lane_ba.mon.replay_wrapped)
    tb_error("no replay crossed the sequence wrap");
endtask

// A NAK arriving while the transmitter asks for STANDBY
task automatic test_nak_standby();
  bit ok;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int burst = 0; burst < 8; burst++) begin
    die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 1024 + 64 * burst);
    while (!die_a.stream_src.idle()) wait_lclk(1);
    // The last data flit of the burst is damaged, so its NAK crosses the idle timer
    lane_ab.mon.corrupt_kind = 1;
    wait_lclk(400);
    lane_ab.mon.corrupt_kind = 0;
  end
  $display("RESULT nak_standby naks=%0d replays=%0d", lane_ba.mon.naks, lane_ab.mon.replays);
  if (lane_ab.mon.replays == 0) tb_error("no replay happened");
endtask

// A lane fails between A's width LM and the switch to the new width
task automatic test_width_fail();
  bit ok;
  int physical;
  logic [31:0] retrains;
  logic [31:0] lanes;
  reset_both();
  keep_narrow_width();
  die_a.apb.apb_write(CD_WPOL_CFG, 32'd256);
  die_b.apb.apb_write(CD_WPOL_CFG, 32'd256);
  bring_up(WIDTH_X16 | SPARE_EN | WPOL_EN, ok);
  if (!ok) return;
  fork
    begin
      for (int n = 0; n < 200; n++) begin
        die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 64);
        wait_lclk(40);
      end
    end
    begin
      int waited = 0;
      while (lane_ab.mon.lm_flits == 0 && waited < 20000) begin
        wait_lclk(1);
        waited++;
      end
      if (lane_ab.mon.lm_flits != 0) begin
        physical = lane_ab.mon.logical_to_physical[2];
        lane_ab.dead_from[physical] = longint'(lane_ab.cycle) + 1;
        tb_note($sformatf("lane %0d fails right after the width LM", physical));
      end
    end
  join
  drain(DRAIN_CYCLES, ok);
  die_a.apb.apb_read(CD_RETRAINS, retrains);
  die_b.apb.apb_read(CD_LANE_STS, lanes);
  $display("RESULT width_fail lm_flits=%0d retrains_a=%0d lane_sts_b=%h", lane_ab.mon.lm_flits,
           retrains, lanes);
  if (lane_ab.mon.lm_flits == 0) tb_error("the width never changed under light load");
  else begin
    if (retrains == 0) tb_error("no retrain after a lane failed during the width change");
    if (lanes[physical] !== 1'b0) tb_error("die B CD_LANE_STS still shows the failed lane");
  end
endtask

// Two dies in STANDBY get traffic in the same cycle
task automatic test_wake_same_cycle();
  bit ok;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int round = 0; round < 6; round++) begin
    wait_lclk(600);
    if (tx_power_state(0) != 1 || tx_power_state(1) != 1)
      tb_error($sformatf(
               "dies not both in STANDBY after 600 idle cycles (%0d, %0d)",
               tx_power_state(
                   0
               ),
               tx_power_state(
                   1
               )
               ));
    die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 256);
    die_b.stream_src.stream_send(8'd1, 8'd1, 8'd0, 256);
    die_a.axi.axi_read(8'd1, REGION_BASIC, 0, 6, BURST_INCR);
    die_b.axi.axi_read(8'd1, REGION_BASIC, 0, 6, BURST_INCR);
  end
endtask

// Q-Channel SLEEP request at die A while a replay is running
task automatic test_qchan_replay();
  bit ok;
  bit accepted;
  int waited = 0;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  lane_ab.mon.fer = 5.0e-2;
  for (int n = 0; n < 6; n++) die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 4096);
  while (lane_ab.mon.replays == 0 && waited < 20000) begin
    wait_lclk(1);
    waited++;
  end
  lane_ab.mon.fer = 0.0;
  if (lane_ab.mon.replays == 0) begin
    tb_error("no replay to race with");
    return;
  end
  die_a.qchan_request(SLEEP, 20000, accepted);
  $display("RESULT qchan_replay accepted=%0d", accepted);
  die_a.qch.withdraw(20000);
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  for (int n = 0; n < 2; n++) die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 4096);
endtask

// AXI traffic at die B in every cycle around die A's SLEEP or OFF handshake
task automatic test_qchan_traffic(input logic [1:0] state);
  bit ok;
  bit accepted;
  int rounds = 0;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int attempt = 0; attempt < 4; attempt++) begin
    // B keeps a write or read on its port every cycle while A asks
    for (int n = 0; n < 200; n++) begin
      if (n % 2) die_b.axi.axi_write(8'(n % 4), REGION_RANDOM + 48'(n * 64), 0, 6, BURST_INCR);
      else die_b.axi.axi_read(8'(n % 4), REGION_RANDOM + 48'(n * 64), 0, 6, BURST_INCR);
    end
    wait_lclk(100 + $urandom % 400);
    if (state == OFF) begin
      lane_ab.mon.reinit_pending = 1;
      lane_ba.mon.reinit_pending = 1;
    end
    die_a.qchan_request(state, 20000, accepted);
    if (accepted) rounds++;
    wait_lclk(500);
    die_a.qch.withdraw(20000);
    die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES * 2, ok);
    if (!ok) return;
    lane_ab.mon.reinit_pending = 0;
    lane_ba.mon.reinit_pending = 0;
    die_b.axi.wait_idle(40000, ok);
    if (!ok) tb_error("die B transactions did not complete around the power handshake");
  end
  $display("RESULT qchan_traffic state=%0d accepted=%0d of 4", state, rounds);
endtask

// Both directions narrow in the same windows, with flit errors hitting LMs and ACKs
task automatic test_width_cross();
  bit ok;
  logic [31:0] power;
  reset_both();
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[31:16] = 16'd2048;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
  die_a.apb.apb_write(CD_WPOL_CFG, 32'd256);
  die_b.apb.apb_write(CD_WPOL_CFG, 32'd256);
  bring_up(WIDTH_X16 | SPARE_EN | WPOL_EN, ok);
  if (!ok) return;
  lane_ab.mon.fer = 1.0e-2;
  lane_ba.mon.fer = 1.0e-2;
  for (int n = 0; n < 300; n++) begin
    die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 64 + 64 * (n % 3));
    die_b.stream_src.stream_send(8'd2, 8'd1, 8'd0, 64 + 64 * (n % 2));
    if (n % 50 == 25) begin
      // A backlog widens at once
      for (int k = 0; k < 4; k++) die_a.stream_src.stream_send(8'd3, 8'd1, 8'd0, 4096);
    end
    wait_lclk(60);
  end
  drain(DRAIN_CYCLES, ok);
  lane_ab.mon.fer = 0.0;
  lane_ba.mon.fer = 0.0;
  $display("RESULT width_cross width_changes=%0d/%0d replays=%0d/%0d%s", lane_ab.mon.width_changes,
           lane_ba.mon.width_changes, lane_ab.mon.replays, lane_ba.mon.replays, fec_fields());
  if (lane_ab.mon.width_changes == 0 || lane_ba.mon.width_changes == 0)
    tb_error("the width did not change in both directions");

  // With FEC on the single bit errors are corrected, LM flits included, on the receiver's
  // correction path
  if (fec_on()) begin
    logic [31:0] retrains_a;
    logic [31:0] retrains_b;
    wait_lclk(500);
    die_a.apb.apb_read(CD_RETRAINS, retrains_a);
    die_b.apb.apb_read(CD_RETRAINS, retrains_b);
    check_fec_counters(retrains_a == 0 && retrains_b == 0);
    if (lane_ab.mon.rx_fec_corrected == 0 || lane_ba.mon.rx_fec_corrected == 0)
      tb_error("no corrected window in one direction, so the correction path was not used");
  end
endtask

// Sparse, mostly zero payloads with flit errors must not cascade into a retrain
task automatic test_retry_sparse();
  bit ok;
  logic [31:0] retrains_a;
  logic [31:0] retrains_b;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  die_a.stream_src.zero_data_pct = 90;
  die_b.stream_src.zero_data_pct = 90;
  die_a.stream_src.sparse_pct = 50;
  die_b.stream_src.sparse_pct = 50;
  lane_ab.mon.fer = 1.0e-2;
  lane_ba.mon.fer = 1.0e-2;
  for (int n = 0; n < 24; n++) begin
    die_a.stream_src.stream_send(8'(n % 2), 8'd1, 8'd0, 4096);
    die_b.stream_src.stream_send(8'(n % 2), 8'd1, 8'd0, 4096);
  end
  drain(DRAIN_CYCLES, ok);
  lane_ab.mon.fer = 0.0;
  lane_ba.mon.fer = 0.0;
  die_a.apb.apb_read(CD_RETRAINS, retrains_a);
  die_b.apb.apb_read(CD_RETRAINS, retrains_b);
  $display("RESULT retry_sparse replays=%0d/%0d retrains=%0d/%0d", lane_ab.mon.replays,
           lane_ba.mon.replays, retrains_a, retrains_b);
  if (retrains_a != 0 || retrains_b != 0)
    tb_error("single flit errors on sparse data caused a retrain");
endtask

// OFF requested at A while a packet sits behind B's stalled m_axis: it must be denied
task automatic test_qchan_stalled_sink();
  bit ok;
  bit accepted;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  die_b.stream_sink.hold = 1;
  die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 4096);
  while (!die_a.stream_src.idle()) wait_lclk(1);
  wait_lclk(300);
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  die_a.qchan_request(OFF, 20000, accepted);
  $display("RESULT qchan_stalled_sink accepted=%0d", accepted);
  if (accepted) tb_error("OFF accepted while a packet waited at the partner's stalled stream port");
  die_a.qch.withdraw(20000);
  lane_ab.mon.reinit_pending = 0;
  lane_ba.mon.reinit_pending = 0;
  die_b.stream_sink.hold = 0;
endtask

task automatic run_test(input string name);
  // A fork per test gives each test's code a C++ function of its own. Verilator
  // inlines tasks, and without it every test lands in one coroutine of 2 million
  // lines that takes gcc 12 GB to compile.
  case (name)
    "bringup_x16": fork test_bringup(0, 0); join
    "bringup_x8": fork test_bringup(1, 0); join
    "bringup_x4": fork test_bringup(2, 0); join
    "bringup_rev_skew_dead": fork test_bringup(0, 1); join
    "axi_basic": fork test_axi_basic(); join
    "pair_stream_x16": fork test_pair_stream(); join
    "wr_throughput": fork test_wr_throughput(); join
    "ar_latency": fork test_ar_latency(); join
    "rd_throughput": fork test_rd_throughput(); join
    "credit_loop": fork test_credit_loop(); join
    "random_mixed": fork test_random_mixed(); join
    "rready_block": fork test_ready_block(1); join
    "bready_block": fork test_ready_block(0); join
    "retry_fer": fork test_retry_fer(); join
    "lane_repair": fork test_lane_repair(); join
    "pm_residency": fork test_pm_residency(); join
    "reset_link_a": fork test_reset_one(0, 0, RESET_IN_ACTIVE); join
    "reset_aux_a": fork test_reset_one(0, 1, RESET_IN_ACTIVE); join
    "stream_pause": fork test_stream_pause(); join
    "ack_only": fork test_ack_only(); join
    "credit_update_lost": fork test_credit_update_lost(); join
    "seq_wrap_replay": fork test_seq_wrap_replay(); join
    "nak_standby": fork test_nak_standby(); join
    "width_fail": fork test_width_fail(); join
    "wake_same_cycle": fork test_wake_same_cycle(); join
    "qchan_replay": fork test_qchan_replay(); join
    "qchan_traffic": fork test_qchan_traffic(SLEEP); join
    "qchan_traffic_off": fork test_qchan_traffic(OFF); join
    "model_cases": fork test_model_cases_file(); join
    "retry_burst": fork test_retry_burst(); join
    "retry_ack_loss": fork test_retry_ack_loss(); join
    "lane_repair_multi": fork test_lane_repair_multi(); join
    "width_policy": fork test_width_policy(); join
    "width_both": fork test_width_both(); join
    "width_replay_lm": fork test_width_replay_lm(); join
    "nak_cross": fork test_nak_cross(); join
    "frame_slip": fork test_frame_slip(); join
    "frame_false_start": fork test_frame_false_start(); join
    "width_cross": fork test_width_cross(); join
    "retry_sparse": fork test_retry_sparse(); join
    "qchan_stalled_sink": fork test_qchan_stalled_sink(); join
    "axi_exclusive_pass": fork test_axi_exclusive_pass(); join
    "axi_exclusive_xmon": fork test_axi_exclusive_xmon(); join
    "raw_throughput": fork test_raw_throughput(); join
    "reclaim_streaming": fork test_reclaim_streaming(); join
    "reclaim_classes": fork test_reclaim_classes(); join
    "width_pairs": fork test_width_pairs(); join
    "source_stall": fork test_source_stall(); join
    "stream_corners": fork test_stream_corners(); join
    "stream_raw_link": fork test_stream_raw_link(); join
    "axi_corners": fork test_axi_corners(); join
    "axi_stress": fork test_axi_stress(); join
    "axi_limits": fork test_axi_limits(); join
    "event_sleep_lane": fork test_event_sleep_lane(); join
    "event_qchan_retrain": fork test_event_qchan_retrain(); join
    "event_sleep_width": fork test_event_sleep_width(); join
    "off_exit_ports": fork test_off_exit_ports(); join
    "sleep_disable": fork test_sleep_disable(); join
    "reg_remote_reset": fork test_reg_remote_reset(); join
    "reg_resp_stale": fork test_reg_resp_stale(); join
    "lane_idle_power": fork test_lane_idle_power(); join
    "stream_flush": fork test_stream_flush(); join
    "tx_flits_retrain": fork test_tx_flits_retrain(); join
    "power_storm": fork test_power_storm(); join
    "qactive_lclk_stop": fork test_qactive_lclk_stop(); join
    "fec_exit_count": fork test_fec_exit_count(); join
    "stale_train_reset": fork test_stale_train_reset(); join
    "stale_train_loss": fork test_stale_train_loss(); join
    "train_ack_race": fork test_train_ack_race(); join
    "fec_count_leave": fork test_fec_count_leave(); join
    "width_switch_idle": fork test_width_switch_idle(); join
    "off_partner_train": fork test_off_partner_train(); join
    default: begin
      bit found;
      run_power_test(name, found);
      if (!found) run_regs_test(name, found);
      if (!found) run_sbout_test(name, found);
      if (!found) run_xrand_test(name, found);
      if (!found) tb_error($sformatf("unknown test %s", name));
    end
  endcase
endtask
