// Random exclusive accesses answered by cd_axm, contended by other IDs

localparam int XRAND_LINES = 4;
localparam int XRAND_PAIRS = 30;
localparam int XRAND_PLAIN_STEPS = 90;
localparam int XRAND_MAX_IDS = 10;

// Queued at the manager or open at s_axi
function automatic bit xrand_id_busy(input bit from_b, input logic [7:0] id);
  if (from_b) begin
    foreach (die_b.axi.aw_queue[i]) if (die_b.axi.aw_queue[i].id == id) return 1;
    foreach (die_b.axi.ar_queue[i]) if (die_b.axi.ar_queue[i].id == id) return 1;
    return axi_ba.local_b_expect[id].size() > 0 || axi_ba.local_r_expect[id].size() > 0;
  end
  foreach (die_a.axi.aw_queue[i]) if (die_a.axi.aw_queue[i].id == id) return 1;
  foreach (die_a.axi.ar_queue[i]) if (die_a.axi.ar_queue[i].id == id) return 1;
  return axi_ab.local_b_expect[id].size() > 0 || axi_ab.local_r_expect[id].size() > 0;
endfunction

task automatic xrand_wait_id(input bit from_b, input logic [7:0] id);
  int waited = 0;
  while (xrand_id_busy(from_b, id) && waited < 20000) begin
    wait_lclk(1);
    waited++;
  end
  if (xrand_id_busy(from_b, id))
    tb_error($sformatf("die %s: id %0d still busy after 20000 cycles", from_b ? "B" : "A", id));
endtask

// AXI4 issues an exclusive write only after its read has completed, so each ID waits for its
// own responses. A two-line burst starts on an even line to stay aligned to its 128 bytes.
task automatic xrand_exclusive_agent(input bit from_b, input logic [7:0] id, input int ids);
  if (int'(id) > ids) return;
  for (int n = 0; n < XRAND_PAIRS; n++) begin
    int len = chance(30) ? 1 : 0;
    int line = len == 1 ? 2 * ($urandom % 2) : $urandom % XRAND_LINES;
    int pick = $urandom % 100;
    if (pick < 80) begin
      int target = line + (len == 1 ? $urandom % 2 : 0);
      if (chance(10)) target = (line + 2) % XRAND_LINES;
      exclusive_access(from_b, 0, id, line, len);
      xrand_wait_id(from_b, id);
      wait_lclk($urandom % 80);
      exclusive_access(from_b, 1, id, target, 0);
    end else if (pick < 90) begin
      exclusive_access(from_b, 1, id, line, len);
    end else begin
      exclusive_access(from_b, 0, id, line, len);
    end
    xrand_wait_id(from_b, id);
    wait_lclk($urandom % 60);
  end
endtask

// Plain reads and writes of the same lines, several outstanding
task automatic xrand_plain_agent(input bit from_b, input logic [7:0] id);
  for (int n = 0; n < XRAND_PLAIN_STEPS; n++) begin
    int len = chance(25) ? 1 : 0;
    int line = $urandom % (XRAND_LINES - len);
    logic [47:0] address = exclusive_line(from_b, line);
    if (chance(50)) begin
      if (from_b) die_b.axi.axi_write(id, address, len, 6, BURST_INCR);
      else die_a.axi.axi_write(id, address, len, 6, BURST_INCR);
    end else begin
      if (from_b) die_b.axi.axi_read(id, address, len, 6, BURST_INCR);
      else die_a.axi.axi_read(id, address, len, 6, BURST_INCR);
    end
    wait_lclk($urandom % 200);
  end
endtask

// Exclusive IDs 1 to ids, so that more than eight replace the oldest reservations
task automatic xrand_die(input bit from_b, input int ids);
  fork
    xrand_exclusive_agent(from_b, 8'd1, ids);
    xrand_exclusive_agent(from_b, 8'd2, ids);
    xrand_exclusive_agent(from_b, 8'd3, ids);
    xrand_exclusive_agent(from_b, 8'd4, ids);
    xrand_exclusive_agent(from_b, 8'd5, ids);
    xrand_exclusive_agent(from_b, 8'd6, ids);
    xrand_exclusive_agent(from_b, 8'd7, ids);
    xrand_exclusive_agent(from_b, 8'd8, ids);
    xrand_exclusive_agent(from_b, 8'd9, ids);
    xrand_exclusive_agent(from_b, 8'd10, ids);
    xrand_plain_agent(from_b, 8'd20);
    xrand_plain_agent(from_b, 8'd21);
  join
endtask

task automatic xrand_backpressure();
  die_a.axi.valid_gap_pct = 20;
  die_b.axi.valid_gap_pct = 20;
  die_a.axi.bready_pct = 70;
  die_b.axi.bready_pct = 70;
  die_a.axi.rready_pct = 70;
  die_b.axi.rready_pct = 70;
  die_a.axi.partial_strobe_pct = 25;
  die_b.axi.partial_strobe_pct = 25;
  die_a.mem.awready_pct = 60;
  die_b.mem.awready_pct = 60;
  die_a.mem.wready_pct = 70;
  die_b.mem.wready_pct = 70;
  die_a.mem.arready_pct = 60;
  die_b.mem.arready_pct = 60;
  die_a.mem.r_gap_pct = 20;
  die_b.mem.r_gap_pct = 20;
  die_a.mem.b_gap_pct = 20;
  die_b.mem.b_gap_pct = 20;
  die_a.mem.read_latency = 30;
  die_b.mem.read_latency = 60;
  die_a.mem.write_latency_spread = 40;
  die_b.mem.write_latency_spread = 40;
  die_a.mem.b_reorder = 4;
  die_b.mem.b_reorder = 4;
  die_a.mem.read_interleave = 4;
  die_b.mem.read_interleave = 4;
endtask

// XMON_EN on both dies. Six IDs per die (+EXCLUSIVE_IDS up to ten) run exclusive pairs on four
// lines while two more write and read the same lines, and the model judges every outcome in the
// orders the specification leaves free.
task automatic test_axi_exclusive_random();
  bit ok;
  int ids = 6;
  void'($value$plusargs("EXCLUSIVE_IDS=%d", ids));
  if (ids < 1 || ids > XRAND_MAX_IDS) $fatal(1, "EXCLUSIVE_IDS=%0d is outside 1 to %0d", ids, XRAND_MAX_IDS);
  reset_both();
  die_a.mem_xmon = 1'b1;
  die_b.mem_xmon = 1'b1;
  axi_ab.xmon = 1;
  axi_ba.xmon = 1;
  axi_ab.xmon_orders = 1;
  axi_ba.xmon_orders = 1;
  bring_up(WIDTH_X16 | SPARE_EN | XMON_EN, ok);
  if (!ok) return;
  xrand_backpressure();
  fork
    xrand_die(0, ids);
    xrand_die(1, ids);
  join
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  for (int d = 0; d < 2; d++) exclusive_readback(d, XRAND_LINES, XRAND_LINES);
  $display("RESULT axi_exclusive_random exokay_writes=%0d/%0d failed_writes=%0d/%0d exokay_reads=%0d/%0d",
           axi_ab.exclusive_write_okay, axi_ba.exclusive_write_okay, axi_ab.exclusive_write_failed,
           axi_ba.exclusive_write_failed, axi_ab.exclusive_read_okay, axi_ba.exclusive_read_okay);
  $display("RESULT axi_exclusive_random contended exokay=%0d/%0d failed=%0d/%0d reads_checked=%0d/%0d histories_max=%0d/%0d",
           axi_ab.contended_okay, axi_ba.contended_okay, axi_ab.contended_failed,
           axi_ba.contended_failed, axi_ab.reads_data_checked, axi_ba.reads_data_checked,
           axi_ab.worlds_max, axi_ba.worlds_max);
  if (axi_ab.exclusive_write_okay < 5 || axi_ba.exclusive_write_okay < 5 ||
      axi_ab.exclusive_write_failed < 5 || axi_ba.exclusive_write_failed < 5)
    tb_error("too few exclusive writes passed or failed to show both outcomes");
  if (axi_ab.contended_okay + axi_ab.contended_failed < 5 ||
      axi_ba.contended_okay + axi_ba.contended_failed < 5)
    tb_error("too few exclusive writes were judged with other writes to their lines in flight");
endtask

task automatic run_xrand_test(input string name, output bit found);
  found = 1;
  case (name)
    "axi_exclusive_random": fork test_axi_exclusive_random(); join
    default: found = 0;
  endcase
endtask
