// AXI4 corner cases at the top level

localparam logic [47:0] REGION_CORNER = 48'h0000_6000_0000;
localparam logic [47:0] REGION_STRESS = 48'h0000_7000_0000;
localparam logic [47:0] TOP_PAGE = 48'hFFFF_FFFF_F000;

typedef struct {
  logic [7:0]  id;
  logic [47:0] addr;
  int          len;
  int          size;
  logic [1:0]  burst;
} corner_burst_t;

// Handshakes at die A's subordinate port
int unsigned corner_aw_a = 0;
int unsigned corner_w_a = 0;
int unsigned corner_ar_a = 0;
int unsigned corner_b_a = 0;
int unsigned corner_r_a = 0;
longint unsigned corner_last_aw_a = 0;
longint unsigned corner_last_ar_a = 0;

always @(posedge lclk) begin
  if (die_a.s_axi_awvalid === 1'b1 && die_a.s_axi_awready === 1'b1) begin
    corner_aw_a++;
    corner_last_aw_a = lclk_cycle;
  end
  if (die_a.s_axi_wvalid === 1'b1 && die_a.s_axi_wready === 1'b1) corner_w_a++;
  if (die_a.s_axi_arvalid === 1'b1 && die_a.s_axi_arready === 1'b1) begin
    corner_ar_a++;
    corner_last_ar_a = lclk_cycle;
  end
  if (die_a.s_axi_bvalid === 1'b1 && die_a.s_axi_bready === 1'b1) corner_b_a++;
  if (die_a.s_axi_rvalid === 1'b1 && die_a.s_axi_rready === 1'b1) corner_r_a++;
end

function automatic corner_burst_t corner_burst(logic [7:0] id, logic [47:0] address, int len,
                                               int size, logic [1:0] burst);
  corner_burst_t item;
  item.id = id;
  item.addr = address;
  item.len = len;
  item.size = size;
  item.burst = burst;
  return item;
endfunction

task automatic corner_write(input bit from_b, input corner_burst_t item);
  if (from_b) die_b.axi.axi_write(item.id, item.addr, item.len, item.size, item.burst);
  else die_a.axi.axi_write(item.id, item.addr, item.len, item.size, item.burst);
endtask

task automatic corner_read(input bit from_b, input corner_burst_t item);
  if (from_b) die_b.axi.axi_read(item.id, item.addr, item.len, item.size, item.burst);
  else die_a.axi.axi_read(item.id, item.addr, item.len, item.size, item.burst);
endtask

function automatic logic [47:0] next_page(ref int page, input logic [47:0] base, input int offset);
  next_page = base + 48'(page * 4096 + offset);
  page++;
endfunction

// One burst per 4 KiB page, so no two writes of the list share a line
function automatic void corner_list(input bit from_b, ref corner_burst_t list[$]);
  logic [7:0] ids[6] = '{8'h00, 8'h01, 8'h7F, 8'h80, 8'hFF, 8'h2A};
  logic [47:0] base = REGION_CORNER + (from_b ? 48'h10_0000 : 48'h0);
  int page = 0;
  list.delete();

  // Narrow INCR from an odd address
  for (int size = 0; size <= 5; size++) begin
    int lengths[3] = '{1, 6, 29};
    foreach (lengths[i])
    list.push_back(corner_burst(ids[list.size()%6], next_page(page, base, 'h203), lengths[i], size,
                                BURST_INCR));
  end

  // FIXED at an unaligned address, every size
  for (int size = 0; size <= 6; size++)
  list.push_back(corner_burst(ids[list.size()%6], next_page(page, base, 'h35), 7, size,
                              BURST_FIXED));
  list.push_back(corner_burst(8'h11, next_page(page, base, 'h7E5), 15, 2, BURST_FIXED));

  // WRAP of every legal length and size, starting inside the window
  for (int size = 0; size <= 6; size++) begin
    for (int l = 0; l < 4; l++) begin
      int len = (2 << l) - 1;
      int first = size % 2 ? len : 1;
      list.push_back(corner_burst(ids[list.size()%6], next_page(page, base, 'h400 + first * (1 << size)),
                                  len, size, BURST_WRAP));
    end
  end

  // 256 beats at every size that fits a page, the last three ending on the boundary
  list.push_back(corner_burst(8'h20, next_page(page, base, 'hE01), 255, 0, BURST_INCR));
  list.push_back(corner_burst(8'h21, next_page(page, base, 'hC03), 255, 1, BURST_INCR));
  list.push_back(corner_burst(8'h22, next_page(page, base, 'hC02), 255, 2, BURST_INCR));
  list.push_back(corner_burst(8'h23, next_page(page, base, 'h800), 255, 3, BURST_INCR));
  list.push_back(corner_burst(8'h24, next_page(page, base, 0), 255, 4, BURST_INCR));

  // Other bursts whose last byte is the last of a page
  list.push_back(corner_burst(8'h30, next_page(page, base, 'hC00), 15, 6, BURST_INCR));
  list.push_back(corner_burst(8'h31, next_page(page, base, 0), 63, 6, BURST_INCR));
  list.push_back(corner_burst(8'h32, next_page(page, base, 'hFC0), 0, 6, BURST_INCR));
  list.push_back(corner_burst(8'h33, next_page(page, base, 'hF6B), 4, 5, BURST_INCR));
  list.push_back(corner_burst(8'h34, next_page(page, base, 'hFFF), 0, 0, BURST_INCR));
  list.push_back(corner_burst(8'h35, next_page(page, base, 'hF81), 3, 5, BURST_INCR));

  // The top page of the address space
  list.push_back(corner_burst(8'hFE, TOP_PAGE, 63, 6, BURST_INCR));
endfunction

// Wait until a die's manager has every response
task automatic corner_wait_idle(input bit from_b, input int max_cycles, input string step);
  bit ok;
  if (from_b) die_b.axi.wait_idle(max_cycles, ok);
  else die_a.axi.wait_idle(max_cycles, ok);
  if (!ok) tb_error($sformatf("%s: die %s manager not idle after %0d cycles", step,
                              from_b ? "B" : "A", max_cycles));
endtask

// A read issued right after the B of a write to the same lines must see that write
task automatic read_after_b(input bit from_b);
  logic [47:0] base = REGION_CORNER + (from_b ? 48'h18_0000 : 48'h8_0000);
  for (int n = 0; n < 8; n++) begin
    corner_burst_t item = corner_burst(8'(n % 3), base + 48'(n * 256 + n * 5), 3, n % 7, BURST_INCR);
    int unsigned done = from_b ? die_b.axi.writes_done : die_a.axi.writes_done;
    corner_write(from_b, item);
    while ((from_b ? die_b.axi.writes_done : die_a.axi.writes_done) == done) @(posedge lclk);
    corner_read(from_b, item);
  end
endtask

// Far memories answer out of order across IDs, with SLVERR and DECERR on some beats
function automatic void memory_disorder(int read_error_pct, int write_error_pct);
  die_a.mem.read_interleave = 8;
  die_b.mem.read_interleave = 8;
  die_a.mem.b_reorder = 8;
  die_b.mem.b_reorder = 8;
  die_a.mem.read_error_pct = read_error_pct;
  die_b.mem.read_error_pct = read_error_pct;
  die_a.mem.write_error_pct = write_error_pct;
  die_b.mem.write_error_pct = write_error_pct;
  die_a.mem.read_latency = 40;
  die_b.mem.read_latency = 25;
  die_a.mem.write_latency = 10;
  die_b.mem.write_latency = 10;
  die_a.mem.write_latency_spread = 40;
  die_b.mem.write_latency_spread = 40;
endfunction

function automatic void memory_in_order();
  memory_defaults();
  die_a.mem.b_reorder = 1;
  die_b.mem.b_reorder = 1;
  die_a.mem.read_error_pct = 0;
  die_b.mem.read_error_pct = 0;
  die_a.mem.write_error_pct = 0;
  die_b.mem.write_error_pct = 0;
endfunction

// Error responses at s_axi against those the far memory sent, and the reordering it did
function automatic void check_disorder(string step);
  int unsigned b_far_ab = die_b.mem.write_slverr + die_b.mem.write_decerr;
  int unsigned r_far_ab = die_b.mem.read_slverr + die_b.mem.read_decerr;
  int unsigned b_far_ba = die_a.mem.write_slverr + die_a.mem.write_decerr;
  int unsigned r_far_ba = die_a.mem.read_slverr + die_a.mem.read_decerr;
  $display("RESULT %s A->B B errors %0d/%0d (SLVERR %0d DECERR %0d) R errors %0d/%0d (SLVERR %0d DECERR %0d) B overtaken %0d R overtaken %0d",
           step, die_a.axi.b_errors, b_far_ab, die_b.mem.write_slverr, die_b.mem.write_decerr,
           die_a.axi.r_errors, r_far_ab, die_b.mem.read_slverr, die_b.mem.read_decerr,
           die_b.mem.b_overtaken, die_b.mem.r_overtaken);
  $display("RESULT %s B->A B errors %0d/%0d (SLVERR %0d DECERR %0d) R errors %0d/%0d (SLVERR %0d DECERR %0d) B overtaken %0d R overtaken %0d",
           step, die_b.axi.b_errors, b_far_ba, die_a.mem.write_slverr, die_a.mem.write_decerr,
           die_b.axi.r_errors, r_far_ba, die_a.mem.read_slverr, die_a.mem.read_decerr,
           die_a.mem.b_overtaken, die_a.mem.r_overtaken);
  if (die_a.axi.b_errors != b_far_ab || die_a.axi.r_errors != r_far_ab)
    tb_error($sformatf("%s: die A saw %0d B and %0d R errors, die B's memory sent %0d and %0d",
                       step, die_a.axi.b_errors, die_a.axi.r_errors, b_far_ab, r_far_ab));
  if (die_b.axi.b_errors != b_far_ba || die_b.axi.r_errors != r_far_ba)
    tb_error($sformatf("%s: die B saw %0d B and %0d R errors, die A's memory sent %0d and %0d",
                       step, die_b.axi.b_errors, die_b.axi.r_errors, b_far_ba, r_far_ba));
  if (die_b.mem.write_slverr == 0 || die_b.mem.write_decerr == 0 || die_b.mem.read_slverr == 0 ||
      die_b.mem.read_decerr == 0 || die_a.mem.write_slverr == 0 || die_a.mem.write_decerr == 0 ||
      die_a.mem.read_slverr == 0 || die_a.mem.read_decerr == 0)
    tb_error($sformatf("%s: an error kind was never sent, so its path is unchecked", step));
  if (die_a.mem.b_overtaken == 0 || die_b.mem.b_overtaken == 0 || die_a.mem.r_overtaken == 0 ||
      die_b.mem.r_overtaken == 0)
    tb_error($sformatf("%s: a far memory answered every response in order", step));
endfunction

// Outstanding limits at die A's s_axi, each with one channel held
task automatic check_limits();
  int unsigned start;
  int unsigned taken;

  int unsigned responses;

  // 64 writes with BREADY low
  start = corner_aw_a;
  responses = corner_b_a;
  die_a.axi.hold_bready = 1;
  for (int n = 0; n < 70; n++)
  die_a.axi.axi_write(8'(n % 8), REGION_CORNER + 48'h20_0000 + 48'(n * 64), 0, 6, BURST_INCR);
  wait_lclk(2500);
  taken = corner_aw_a - start;
  $display("RESULT axi_limits aw_with_bready_low=%0d limit=64 last_at=%0d b_taken=%0d", taken,
           corner_last_aw_a, corner_b_a - responses);
  if (taken != 64) tb_error($sformatf("%0d AWs accepted with BREADY low, expected 64", taken));
  die_a.axi.hold_bready = 0;
  corner_wait_idle(0, 20000, "BREADY released");

  // 128 reads with RREADY low
  start = corner_ar_a;
  responses = corner_r_a;
  die_a.axi.hold_rready = 1;
  for (int n = 0; n < 132; n++)
  die_a.axi.axi_read(8'(n % 8), REGION_CORNER + 48'h20_0000 + 48'(n * 64), 0, 6, BURST_INCR);
  wait_lclk(2500);
  taken = corner_ar_a - start;
  $display("RESULT axi_limits ar_with_rready_low=%0d limit=128 last_at=%0d r_taken=%0d", taken,
           corner_last_ar_a, corner_r_a - responses);
  if (taken != 128) tb_error($sformatf("%0d ARs accepted with RREADY low, expected 128", taken));
  die_a.axi.hold_rready = 0;
  corner_wait_idle(0, 20000, "RREADY released");

  // W ahead of AW, one beat per burst so that beats and bursts agree
  start = corner_w_a;
  die_a.axi.hold_aw = 1;
  for (int n = 0; n < 132; n++)
  die_a.axi.axi_write(8'(n % 8), REGION_CORNER + 48'h30_0000 + 48'(n * 64 + n % 64), 0, n % 7,
                      BURST_INCR);
  wait_lclk(1500);
  taken = corner_w_a - start;
  $display("RESULT axi_limits w_bursts_ahead_of_aw=%0d limit=128", taken);
  if (taken > 128 || taken == 0)
    tb_error($sformatf("%0d W bursts accepted with no AW, expected 1 to 128", taken));
  die_a.axi.hold_aw = 0;
  corner_wait_idle(0, 20000, "AW released");

  // AW ahead of W
  start = corner_aw_a;
  die_a.axi.hold_w = 1;
  for (int n = 0; n < 70; n++)
  die_a.axi.axi_write(8'(n % 8), REGION_CORNER + 48'h40_0000 + 48'(n * 128), 1, 6, BURST_INCR);
  wait_lclk(1500);
  taken = corner_aw_a - start;
  $display("RESULT axi_limits aw_ahead_of_w=%0d limit=64", taken);
  if (taken > 64 || taken == 0)
    tb_error($sformatf("%0d AWs accepted with no W, expected 1 to 64", taken));
  die_a.axi.hold_w = 0;
  corner_wait_idle(0, 20000, "W released");
endtask

task automatic test_axi_corners();
  bit ok;
  corner_burst_t list_a[$];
  corner_burst_t list_b[$];
  int unsigned checked_ab;
  int unsigned checked_ba;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;

  // Directed bursts both ways, then read back
  die_a.axi.partial_strobe_pct = 50;
  die_b.axi.partial_strobe_pct = 50;
  corner_list(0, list_a);
  corner_list(1, list_b);
  foreach (list_a[i]) corner_write(0, list_a[i]);
  foreach (list_b[i]) corner_write(1, list_b[i]);
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  checked_ab = axi_ab.reads_data_checked;
  checked_ba = axi_ba.reads_data_checked;
  foreach (list_a[i]) begin
    corner_burst_t item = list_a[i];
    item.id ^= 8'h40;
    corner_read(0, item);
  end
  foreach (list_b[i]) begin
    corner_burst_t item = list_b[i];
    item.id ^= 8'h40;
    corner_read(1, item);
  end
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  if (axi_ab.reads_data_checked - checked_ab != list_a.size() ||
      axi_ba.reads_data_checked - checked_ba != list_b.size())
    tb_error($sformatf("read back %0d of %0d and %0d of %0d bursts against the reference memory",
                       axi_ab.reads_data_checked - checked_ab, list_a.size(),
                       axi_ba.reads_data_checked - checked_ba, list_b.size()));

  // Read right behind the B of the same lines
  checked_ab = axi_ab.reads_data_checked;
  checked_ba = axi_ba.reads_data_checked;
  fork
    read_after_b(0);
    read_after_b(1);
  join
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  if (axi_ab.reads_data_checked - checked_ab != 8 || axi_ba.reads_data_checked - checked_ba != 8)
    tb_error($sformatf("reads after B: %0d and %0d of 8 checked",
                       axi_ab.reads_data_checked - checked_ab,
                       axi_ba.reads_data_checked - checked_ba));

  // Out of order across 16 IDs with error responses
  memory_disorder(10, 25);
  random_axi(1, 80, REGION_CORNER + 48'h80_0000, 1 << 20, 50, 32);
  random_axi(0, 80, REGION_CORNER + 48'h80_0000, 1 << 20, 50, 32);
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  check_disorder("axi_corners");
  memory_in_order();
endtask

task automatic test_axi_limits();
  bit ok;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  check_limits();
endtask

// Random legal burst for the stress test
function automatic corner_burst_t stress_burst(logic [47:0] base, bit hot);
  corner_burst_t item;
  int pick = $urandom % 100;
  int span = hot ? 8192 : 1 << 20;
  int bytes;
  item.id = $urandom % 8 == 0 ? 8'($urandom) : 8'($urandom % 16);
  item.size = $urandom % 2 ? 6 : $urandom % 7;
  bytes = 1 << item.size;
  if (pick < 20) begin
    int total;
    item.burst = BURST_WRAP;
    item.len = (2 << ($urandom % 4)) - 1;
    total = bytes * (item.len + 1);
    item.addr = base + 48'((($urandom % span) / total) * total + ($urandom % (item.len + 1)) * bytes);
  end else if (pick < 35) begin
    item.burst = BURST_FIXED;
    item.len = $urandom % 16;
    item.addr = base + 48'($urandom % span);
  end else begin
    int page = ($urandom % span) / 4096;
    int first;
    int room;
    item.burst = BURST_INCR;
    if (pick < 45) begin
      // Ending on the page boundary
      item.len = $urandom % (bytes < 16 ? 256 : 4096 / bytes);
      first = 4096 - (item.len + 1) * bytes;
    end else if (pick < 50 && item.size <= 4) begin
      item.len = 255;
      first = ($urandom % (4096 - 256 * bytes + 1) / bytes) * bytes;
    end else begin
      first = $urandom % 4096;
      room = (4096 - (first / bytes) * bytes) / bytes;
      item.len = $urandom % 33;
      if (item.len > room - 1) item.len = room - 1;
    end
    if (item.size > 0 && $urandom % 2 && first % bytes == 0)
      first += 1 + $urandom % (bytes - 1);
    item.addr = base + 48'(page * 4096 + first);
  end
  return item;
endfunction

task automatic test_axi_stress();
  bit ok;
  corner_burst_t written_a[$];
  corner_burst_t written_b[$];
  int unsigned checked_ab;
  int unsigned checked_ba;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;

  // Back-pressure on every channel at both ends
  die_a.axi.valid_gap_pct = 30;
  die_b.axi.valid_gap_pct = 30;
  die_a.axi.bready_pct = 40;
  die_b.axi.bready_pct = 40;
  die_a.axi.rready_pct = 40;
  die_b.axi.rready_pct = 40;
  die_a.axi.partial_strobe_pct = 40;
  die_b.axi.partial_strobe_pct = 40;
  die_a.axi.wuser_change_pct = 10;
  die_b.axi.wuser_change_pct = 10;
  die_a.mem.awready_pct = 40;
  die_b.mem.awready_pct = 40;
  die_a.mem.wready_pct = 40;
  die_b.mem.wready_pct = 40;
  die_a.mem.arready_pct = 40;
  die_b.mem.arready_pct = 40;
  die_a.mem.r_gap_pct = 30;
  die_b.mem.r_gap_pct = 30;
  die_a.mem.b_gap_pct = 30;
  die_b.mem.b_gap_pct = 30;
  die_a.mem.ruser_per_beat = 1;
  die_b.mem.ruser_per_beat = 1;
  die_a.mem.buser_random = 1;
  die_b.mem.buser_random = 1;
  memory_disorder(4, 15);

  // A quarter of the bursts go to an 8 KiB window, so reads and writes meet there
  for (int round = 0; round < 3; round++) begin
    for (int n = 0; n < 40; n++) begin
      for (int side = 0; side < 2; side++) begin
        logic [47:0] base = REGION_STRESS + (side ? 48'h100_0000 : 48'h0);
        bit hot = $urandom % 4 == 0;
        corner_burst_t item = stress_burst(hot ? base + 48'h80_0000 : base, hot);
        if ($urandom % 100 < 45) corner_read(side, item);
        else begin
          corner_write(side, item);
          if (side) written_b.push_back(item);
          else written_a.push_back(item);
        end
      end
    end
    wait_lclk(3000);
  end
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;

  // Read every written burst back; lines that two writes met in flight stay unchecked
  checked_ab = axi_ab.reads_data_checked;
  checked_ba = axi_ba.reads_data_checked;
  foreach (written_a[i]) corner_read(0, written_a[i]);
  foreach (written_b[i]) corner_read(1, written_b[i]);
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  $display("RESULT axi_stress read back %0d/%0d A->B and %0d/%0d B->A bursts checked",
           axi_ab.reads_data_checked - checked_ab, written_a.size(),
           axi_ba.reads_data_checked - checked_ba, written_b.size());
  if (axi_ab.reads_data_checked - checked_ab < written_a.size() / 2 ||
      axi_ba.reads_data_checked - checked_ba < written_b.size() / 2)
    tb_error("fewer than half of the read-back bursts could be checked");
  check_disorder("axi_stress");
endtask
