// AXI4 reference model for one direction: requests at one die's s_axi, issue at the far m_axi

module tb_axi_ref (
    input logic lclk,

    // Local subordinate port
    input tb_pkg::axi_req_t       loc_aw,
    input logic                   loc_aw_valid,
    input logic                   loc_aw_ready,
    input tb_pkg::axi_w_t         loc_w,
    input logic                   loc_w_valid,
    input logic                   loc_w_ready,
    input logic             [7:0] loc_b_id,
    input logic             [1:0] loc_b_resp,
    input logic             [7:0] loc_b_user,
    input logic                   loc_b_valid,
    input logic                   loc_b_ready,
    input tb_pkg::axi_req_t       loc_ar,
    input logic                   loc_ar_valid,
    input logic                   loc_ar_ready,
    input tb_pkg::axi_r_t         loc_r,
    input logic                   loc_r_valid,
    input logic                   loc_r_ready,

    // Far manager port
    input tb_pkg::axi_req_t       far_aw,
    input logic                   far_aw_valid,
    input logic                   far_aw_ready,
    input tb_pkg::axi_w_t         far_w,
    input logic                   far_w_valid,
    input logic                   far_w_ready,
    input logic             [7:0] far_b_id,
    input logic             [1:0] far_b_resp,
    input logic             [7:0] far_b_user,
    input logic                   far_b_valid,
    input logic                   far_b_ready,
    input tb_pkg::axi_req_t       far_ar,
    input logic                   far_ar_valid,
    input logic                   far_ar_ready,
    input tb_pkg::axi_r_t         far_r,
    input logic                   far_r_valid,
    input logic                   far_r_ready
);

  import tb_pkg::*;

  string name = "axi";

  // Link loss allowed: SLVERR completes any outstanding transaction
  bit allow_loss = 0;

  // Exclusives: xmon when the far cd_axm answers them (CD_LINK_CFG.XMON_EN), far_exclusive when
  // the far memory has a monitor of its own and so leaves a failed exclusive write undone
  bit xmon = 0;
  bit far_exclusive = 0;
  localparam int RESERVATIONS = 8;

  // Statistics
  int unsigned writes_checked = 0;
  int unsigned reads_checked = 0;
  int unsigned reads_data_checked = 0;
  int unsigned slverr_writes = 0;
  int unsigned slverr_reads = 0;
  longint unsigned write_bytes = 0;
  longint unsigned read_bytes = 0;
  int unsigned exclusive_read_okay = 0;
  int unsigned exclusive_write_okay = 0;
  int unsigned exclusive_write_failed = 0;
  int unsigned side_fields_checked = 0;
  int unsigned w_user_checked = 0;
  int unsigned b_user_checked = 0;
  int unsigned r_user_checked = 0;

  // Values seen at the far port and returned locally, so a test can show its side fields varied
  bit [255:0] seen_axuser = '0;
  bit [15:0] seen_qos = '0;
  bit [15:0] seen_region = '0;
  bit [15:0] seen_cache = '0;
  bit [7:0] seen_prot = '0;
  bit [255:0] seen_wuser = '0;
  bit [255:0] seen_buser = '0;
  bit [255:0] seen_ruser = '0;
  longint ar_latency_min = -1;
  longint ar_latency_max = -1;
  longint ar_latency_sum = 0;
  int unsigned ar_latency_count = 0;

  longint unsigned cycle = 0;

  // Writes, numbered in local AW order
  axi_req_t write_request[int];
  axi_w_t write_beat[longint];
  bit write_cancelled[int];
  bit write_issued[int];
  logic [9:0] far_b_value[int];
  int local_aws = 0;
  int local_bursts = 0;
  int local_beat = 0;
  int far_aw_expect[256][$];
  int local_b_expect[256][$];
  int far_b_expect[256][$];
  int far_w_order[$];
  int far_beat = 0;
  axi_w_t far_w_early[$];

  // Reads, numbered in local AR order
  axi_req_t read_request[int];
  axi_r_t far_read_beat[longint];
  int far_read_count[int];
  int local_read_count[int];
  bit read_cancelled[int];
  bit read_unsettled[int];
  longint read_snapshot[int];
  longint unsigned read_issue_cycle[int];
  int local_reads = 0;
  int far_ar_expect[256][$];
  int local_r_expect[256][$];
  int far_r_expect[256][$];
  longint unsigned far_ar_since = 0;
  bit far_ar_waiting = 0;

  // Reference memory and per-line write tracking
  logic [7:0] ref_memory[logic [47:0]];
  int line_pending[longint];
  int line_writes[longint];
  bit line_unknown[longint];

  // Reservations of the far cd_axm, oldest first, and exclusive reads not yet issued there
  typedef longint line_list_t[$];
  logic [7:0] reserve_order[$];
  line_list_t reserve_lines[int];
  int exclusive_reads_open = 0;

  // Exclusives judged in every allowed order (xmon_orders). A far access takes effect at some
  // cycle from its valid to its handshake, and a failed exclusive write is decided unseen between
  // its AW and its B at s_axi. Each world is one history that the outcomes so far allow.
  bit xmon_orders = 0;
  typedef struct {
    int held[$];
    bit aw_applied;
    bit ar_applied;
    bit fail_seen[int];
  } xmon_world_t;
  xmon_world_t worlds[$];
  bit exclusive_open[int];
  bit exclusive_contended[int];
  int aw_pending = -1;
  int ar_pending = -1;
  bit aw_looked = 0;
  bit ar_looked = 0;
  bit xmon_lenient = 0;
  int far_reads_open = 0;
  bit far_exclusive_read_open = 0;
  int memory_order[$];
  int unsigned worlds_max = 1;
  int unsigned contended_okay = 0;
  int unsigned contended_failed = 0;

  initial begin
    xmon_world_t start;
    worlds.push_back(start);
  end

  function automatic logic [7:0] ref_byte(logic [47:0] address);
    return ref_memory.exists(address) ? ref_memory[address] : mem_init_byte(address);
  endfunction

  function automatic longint line_of(axi_req_t request, int n);
    logic [47:0] address = beat_addr(request, n);
    return longint'(address[47:6]);
  endfunction

  function automatic string describe(axi_req_t r);
    return $sformatf(
        "id %0d addr %h len %0d size %0d burst %0d lock %0d cache %h prot %h qos %h region %h user %h",
        r.id,
        r.addr,
        r.len,
        r.size,
        r.burst,
        r.lock,
        r.cache,
        r.prot,
        r.qos,
        r.region,
        r.user
    );
  endfunction

  // Side fields that differ between two requests, by name
  function automatic string field_diff(axi_req_t expected, axi_req_t seen);
    string text = "";
    if (expected.id != seen.id) text = {text, " id"};
    if (expected.addr != seen.addr) text = {text, " addr"};
    if (expected.len != seen.len) text = {text, " len"};
    if (expected.size != seen.size) text = {text, " size"};
    if (expected.burst != seen.burst) text = {text, " burst"};
    if (expected.lock != seen.lock) text = {text, " lock"};
    if (expected.cache != seen.cache) text = {text, " cache"};
    if (expected.prot != seen.prot) text = {text, " prot"};
    if (expected.qos != seen.qos) text = {text, " qos"};
    if (expected.region != seen.region) text = {text, " region"};
    if (expected.user != seen.user) text = {text, " user"};
    return text;
  endfunction

  // The far port sees an exclusive as a normal access when cd_axm answers it
  function automatic axi_req_t far_form(axi_req_t request);
    axi_req_t far = request;
    if (xmon) far.lock = 1'b0;
    return far;
  endfunction

  // Lines a burst touches, each once. A WRAP burst can come back to its first line, which must
  // not count as a second write pending on that line.
  function automatic void burst_lines(axi_req_t request, ref longint lines[$]);
    longint line;
    lines.delete();
    for (int n = 0; n <= request.len; n++) begin
      bit listed;
      listed = 0;
      line = line_of(request, n);
      foreach (lines[i]) if (lines[i] == line) listed = 1;
      if (!listed) lines.push_back(line);
    end
  endfunction

  function automatic longint write_count_of(axi_req_t request, output bit unsettled);
    longint lines[$];
    longint total = 0;
    unsettled = 0;
    burst_lines(request, lines);
    foreach (lines[i]) begin
      if (line_writes.exists(lines[i])) total += line_writes[lines[i]];
      if (line_pending.exists(lines[i]) && line_pending[lines[i]] > 0) unsettled = 1;
      if (line_unknown.exists(lines[i])) unsettled = 1;
    end
    return total;
  endfunction

  // Local AW: expect it once at the far port
  function automatic void local_aw_event();
    longint lines[$];
    int k = local_aws++;
    write_request[k]   = loc_aw;
    write_cancelled[k] = 0;
    far_aw_expect[loc_aw.id].push_back(k);
    local_b_expect[loc_aw.id].push_back(k);
    burst_lines(loc_aw, lines);
    foreach (lines[i]) begin
      if (!line_pending.exists(lines[i])) line_pending[lines[i]] = 0;
      if (!line_writes.exists(lines[i])) line_writes[lines[i]] = 0;
      if (line_pending[lines[i]] > 0 && !xmon_orders) line_unknown[lines[i]] = 1;
      if (line_pending[lines[i]] > 0 && xmon_orders && loc_aw.lock) exclusive_contended[k] = 1;
      line_pending[lines[i]]++;
      line_writes[lines[i]]++;
    end
    if (xmon_orders) exclusive_write_arrived(k);
  endfunction

  function automatic void local_w_event();
    write_beat[longint'(local_bursts)*256+local_beat] = loc_w;
    if (loc_w.last) begin
      local_bursts++;
      local_beat = 0;
      if (xmon_orders) memory_drain();
    end else local_beat++;
  endfunction

  // Pop the oldest expected entry of an ID, skipping cancelled ones that never crossed and
  // exclusive writes that the far cd_axm may have failed without issuing them
  function automatic int take_expected(input axi_req_t seen, input bit is_write);
    while ((is_write ? far_aw_expect[seen.id].size() : far_ar_expect[seen.id].size()) > 0) begin
      int index = is_write ? far_aw_expect[seen.id].pop_front() : far_ar_expect[seen.id].pop_front();
      axi_req_t expected = far_form(is_write ? write_request[index] : read_request[index]);
      bit cancelled = is_write ? write_cancelled[index] : read_cancelled[index];
      bit optional = is_write && xmon && write_request[index].lock;
      if (expected == seen) begin
        side_fields_checked++;
        seen_axuser[seen.user] = 1'b1;
        seen_qos[seen.qos] = 1'b1;
        seen_region[seen.region] = 1'b1;
        seen_cache[seen.cache] = 1'b1;
        seen_prot[seen.prot] = 1'b1;
        return index;
      end
      if (!cancelled && !optional) begin
        tb_error($sformatf(
                 "%s far %s mismatch in%s: expected %s, seen %s",
                 name,
                 is_write ? "AW" : "AR",
                 field_diff(
                     expected, seen
                 ),
                 describe(
                     expected
                 ),
                 describe(
                     seen
                 )
                 ));
        return index;
      end
    end
    tb_error($sformatf("%s unexpected far %s %s", name, is_write ? "AW" : "AR", describe(seen)));
    return -1;
  endfunction

  // Reservation rules of the specification (AXI ports, CD_LINK_CFG.XMON_EN)
  function automatic bit lines_overlap(line_list_t a, line_list_t b);
    foreach (a[i]) foreach (b[j]) if (a[i] == b[j]) return 1;
    return 0;
  endfunction

  function automatic bit lines_cover(line_list_t outer, line_list_t inner);
    foreach (inner[i]) begin
      bit found = 0;
      foreach (outer[j]) if (outer[j] == inner[i]) found = 1;
      if (!found) return 0;
    end
    return 1;
  endfunction

  function automatic void reserve(axi_req_t request);
    longint lines[$];
    burst_lines(request, lines);
    foreach (reserve_order[i])
      if (reserve_order[i] == request.id) begin
        reserve_order.delete(i);
        break;
      end
    if (reserve_order.size() >= RESERVATIONS) begin
      reserve_lines.delete(int'(reserve_order[0]));
      void'(reserve_order.pop_front());
    end
    reserve_order.push_back(request.id);
    reserve_lines[int'(request.id)] = lines;
  endfunction

  function automatic bit reservation_holds(axi_req_t request);
    longint lines[$];
    burst_lines(request, lines);
    if (!reserve_lines.exists(int'(request.id))) return 0;
    return lines_cover(reserve_lines[int'(request.id)], lines);
  endfunction

  function automatic void clear_overlapping(axi_req_t request);
    longint lines[$];
    logic [7:0] kept[$];
    burst_lines(request, lines);
    foreach (reserve_order[i]) begin
      if (lines_overlap(reserve_lines[int'(reserve_order[i])], lines))
        reserve_lines.delete(int'(reserve_order[i]));
      else kept.push_back(reserve_order[i]);
    end
    reserve_order = kept;
  endfunction

  // Link loss at the far die
  function automatic void xmon_clear();
    reserve_order.delete();
    reserve_lines.delete();
    exclusive_reads_open = 0;
    if (xmon_orders) begin
      xmon_world_t start;
      worlds.delete();
      worlds.push_back(start);
      exclusive_open.delete();
    end
  endfunction

  // Reservations of one world, with each entry named by its exclusive read
  function automatic bit world_holds(xmon_world_t world, int k);
    longint lines[$];
    longint reserved[$];
    burst_lines(write_request[k], lines);
    foreach (world.held[i])
      if (read_request[world.held[i]].id == write_request[k].id) begin
        burst_lines(read_request[world.held[i]], reserved);
        return lines_cover(reserved, lines);
      end
    return 0;
  endfunction

  function automatic void world_reserve(inout xmon_world_t world, input int j);
    foreach (world.held[i])
      if (read_request[world.held[i]].id == read_request[j].id) begin
        world.held.delete(i);
        break;
      end
    if (world.held.size() >= RESERVATIONS) void'(world.held.pop_front());
    world.held.push_back(j);
  endfunction

  function automatic void world_clear(inout xmon_world_t world, input int k);
    longint lines[$];
    longint reserved[$];
    int kept[$];
    burst_lines(write_request[k], lines);
    foreach (world.held[i]) begin
      burst_lines(read_request[world.held[i]], reserved);
      if (!lines_overlap(reserved, lines)) kept.push_back(world.held[i]);
    end
    world.held = kept;
  endfunction

  // An exclusive write still to be decided may fail in this world from now on
  function automatic void world_note_fails(inout xmon_world_t world);
    foreach (exclusive_open[k])
      if (!(world.aw_applied && k == aw_pending) && !world_holds(world, k))
        world.fail_seen[k] = 1;
  endfunction

  function automatic string world_key(xmon_world_t world);
    string key = $sformatf("%0d%0d:", world.aw_applied, world.ar_applied);
    foreach (world.held[i]) key = {key, $sformatf("%0d,", world.held[i])};
    key = {key, ":"};
    foreach (world.fail_seen[k]) key = {key, $sformatf("%0d,", k)};
    return key;
  endfunction

  // The pending far AW and exclusive AR taken now, in the order given. An exclusive write
  // issued without its reservation rules the world out.
  function automatic bit world_take(inout xmon_world_t world, input bit take_aw, input bit take_ar,
                                    input bit ar_first);
    for (int step = 0; step < 2; step++) begin
      if (take_aw && step == (ar_first ? 1 : 0)) begin
        if (write_request[aw_pending].lock && !world_holds(world, aw_pending) && !xmon_lenient)
          return 0;
        world_clear(world, aw_pending);
        world.aw_applied = 1;
        world_note_fails(world);
      end
      if (take_ar && step == (ar_first ? 0 : 1)) begin
        world_reserve(world, ar_pending);
        world.ar_applied = 1;
        world_note_fails(world);
      end
    end
    return 1;
  endfunction

  // The index take_expected will return at the handshake, found without taking it
  function automatic int peek_expected(input axi_req_t seen, input bit is_write);
    int count = is_write ? far_aw_expect[seen.id].size() : far_ar_expect[seen.id].size();
    for (int i = 0; i < count; i++) begin
      int index = is_write ? far_aw_expect[seen.id][i] : far_ar_expect[seen.id][i];
      axi_req_t expected = far_form(is_write ? write_request[index] : read_request[index]);
      bit cancelled = is_write ? write_cancelled[index] : read_cancelled[index];
      bit optional = is_write && xmon && write_request[index].lock;
      if (expected == seen) return index;
      if (!cancelled && !optional) return -1;
    end
    return -1;
  endfunction

  // Far valids at the start of a cycle: the access may take effect from now on
  function automatic void xmon_look();
    if (far_aw_valid === 1'b1 && !aw_looked) begin
      aw_looked  = 1;
      aw_pending = peek_expected(far_aw, 1);
    end
    if (far_ar_valid === 1'b1 && !ar_looked) begin
      int j = peek_expected(far_ar, 0);
      ar_looked = 1;
      if (j >= 0 && read_request[j].lock) ar_pending = j;
    end
  endfunction

  // Every world branches on taking each pending far access now or later, and a handshake
  // leaves no later
  function automatic void xmon_step(bit aw_fire, bit ar_fire);
    xmon_world_t next[$];
    bit listed[string];
    if (aw_pending >= 0 || ar_pending >= 0) begin
      for (int attempt = 0; attempt < 2 && next.size() == 0; attempt++) begin
        xmon_lenient = attempt == 1;
        foreach (worlds[w]) begin
          bit aw_free = aw_pending >= 0 && !worlds[w].aw_applied;
          bit ar_free = ar_pending >= 0 && !worlds[w].ar_applied;
          // 0 neither, 1 AW, 2 AR, 3 AW then AR, 4 AR then AW
          for (int choice = 0; choice < 5; choice++) begin
            bit take_aw = choice == 1 || choice >= 3;
            bit take_ar = choice >= 2;
            xmon_world_t world;
            string key;
            if ((take_aw && !aw_free) || (take_ar && !ar_free)) continue;
            if ((aw_free && !take_aw && aw_fire) || (ar_free && !take_ar && ar_fire)) continue;
            world = worlds[w];
            if (!world_take(world, take_aw, take_ar, choice == 4)) continue;
            if (aw_fire) begin
              world.aw_applied = 0;
              world.fail_seen.delete(aw_pending);
            end
            if (ar_fire) world.ar_applied = 0;
            key = world_key(world);
            if (!listed.exists(key)) begin
              listed[key] = 1;
              next.push_back(world);
            end
          end
        end
        if (next.size() == 0)
          tb_error($sformatf(
                   "%s exclusive write %0d issued at the far port without its reservation in every order the specification allows: %s",
                   name, aw_pending, describe(write_request[aw_pending])));
      end
      xmon_lenient = 0;
      worlds = next;
      if (worlds.size() > worlds_max) worlds_max = worlds.size();
      if (worlds.size() > 4096)
        tb_error($sformatf("%s %0d exclusive monitor histories open", name, worlds.size()));
    end
    if (aw_fire) begin
      if (aw_pending >= 0) exclusive_open.delete(aw_pending);
      aw_pending = -1;
      aw_looked  = 0;
    end
    if (ar_fire) begin
      ar_pending = -1;
      ar_looked  = 0;
    end
  endfunction

  // A write accepted at s_axi: exclusives it overlaps are contended, and an exclusive write
  // opens its decision window
  function automatic void exclusive_write_arrived(int k);
    longint lines[$];
    longint others[$];
    burst_lines(write_request[k], lines);
    foreach (exclusive_open[e]) begin
      burst_lines(write_request[e], others);
      if (lines_overlap(lines, others)) exclusive_contended[e] = 1;
    end
    if (!write_request[k].lock) return;
    exclusive_open[k] = 1;
    foreach (worlds[w]) if (!world_holds(worlds[w], k)) worlds[w].fail_seen[k] = 1;
  endfunction

  // An exclusive write answered OKAY without being issued: some allowed order must have had its
  // reservation missing within its window, and the worlds that did not are dropped
  function automatic void judge_failed(int k);
    xmon_world_t kept[$];
    foreach (worlds[w]) if (worlds[w].fail_seen.exists(k)) kept.push_back(worlds[w]);
    if (kept.size() == 0)
      tb_error($sformatf(
               "%s exclusive write %0d failed although its reservation held from its AW to its B in every order the specification allows: %s",
               name, k, describe(write_request[k])));
    else worlds = kept;
    foreach (worlds[w]) worlds[w].fail_seen.delete(k);
    exclusive_open.delete(k);
    if (exclusive_contended.exists(k)) contended_failed++;
    exclusive_contended.delete(k);
  endfunction

  // Write k's strobed bytes into the reference memory
  function automatic void apply_write(int k);
    for (int n = 0; n <= write_request[k].len; n++) begin
      logic [47:0] address = beat_addr(write_request[k], n);
      logic [47:0] base = {address[47:6], 6'b0};
      axi_w_t beat = write_beat[longint'(k)*256+n];
      for (int b = 0; b < 64; b++) if (beat.strb[b]) ref_memory[base+48'(b)] = beat.data[8*b+:8];
      write_bytes += $countones(beat.strb);
    end
  endfunction

  // Issued writes reach the reference memory in their far AW order, once their data is in
  function automatic void memory_drain();
    while (memory_order.size() > 0) begin
      int k = memory_order[0];
      for (int n = 0; n <= write_request[k].len; n++)
        if (!write_beat.exists(longint'(k) * 256 + n)) return;
      apply_write(k);
      void'(memory_order.pop_front());
    end
  endfunction

  // An exclusive read waits for every other read at the far port and holds later ones back
  // until its RLAST. A last beat in the same cycle counts as done.
  function automatic void far_read_order(int j);
    bit last_now = far_r_valid === 1'b1 && far_r_ready === 1'b1 && far_r.last;
    int open = far_reads_open - (last_now ? 1 : 0);
    if (far_exclusive_read_open && !last_now)
      tb_error($sformatf("%s far AR of read %0d while an exclusive read is outstanding there: %s",
                         name, j, describe(read_request[j])));
    if (read_request[j].lock && open > 0)
      tb_error($sformatf("%s exclusive read %0d issued at the far port with %0d reads outstanding",
                         name, j, open));
    far_reads_open++;
    if (read_request[j].lock) far_exclusive_read_open = 1;
  endfunction

  // Distinct values of each side field, as "name=count" pairs
  function automatic string side_field_summary();
    return $sformatf(
        "awuser/aruser=%0d qos=%0d region=%0d cache=%0d prot=%0d wuser=%0d buser=%0d ruser=%0d",
        $countones(seen_axuser),
        $countones(seen_qos),
        $countones(seen_region),
        $countones(seen_cache),
        $countones(seen_prot),
        $countones(seen_wuser),
        $countones(seen_buser),
        $countones(seen_ruser)
    );
  endfunction

  function automatic bit side_fields_varied();
    return $countones(seen_axuser) > 1 && $countones(seen_qos) > 1 && $countones(seen_region) > 1 &&
        $countones(seen_cache) > 1 && $countones(seen_prot) > 1 && $countones(seen_wuser) > 1 &&
        $countones(seen_buser) > 1 && $countones(seen_ruser) > 1;
  endfunction

  function automatic bit exclusive_unsettled(axi_req_t request);
    longint lines[$];
    burst_lines(request, lines);
    if (exclusive_reads_open > 0) return 1;
    foreach (lines[i])
      if (line_pending.exists(lines[i]) && line_pending[lines[i]] > 1) return 1;
    return 0;
  endfunction

  function automatic void far_aw_event();
    int k = take_expected(far_aw, 1);
    far_w_order.push_back(k);
    if (k >= 0) begin
      far_b_expect[far_aw.id].push_back(k);
      write_issued[k] = 1;
      if (xmon_orders) begin
        memory_order.push_back(k);
        memory_drain();
      end
      if (xmon) begin
        if (write_request[k].lock && !reservation_holds(write_request[k]) &&
            !exclusive_unsettled(write_request[k]) && !xmon_orders)
          tb_error($sformatf("%s exclusive write %0d issued without a reservation: %s", name, k,
                             describe(write_request[k])));
        clear_overlapping(write_request[k]);
      end
    end
    far_w_drain();
  endfunction

  // AXI4 lets a W beat complete before its AW, so beats wait here for their AW
  function automatic void far_w_event();
    far_w_early.push_back(far_w);
    far_w_drain();
  endfunction

  function automatic void far_w_drain();
    while (far_w_early.size() > 0 && far_w_order.size() > 0)
      far_w_check(far_w_early.pop_front());
  endfunction

  function automatic void far_w_check(input axi_w_t beat);
    int k;
    axi_w_t expected;
    k = far_w_order[0];
    if (k >= 0) begin
      longint key = longint'(k) * 256 + far_beat;
      bit filler = allow_loss && beat.strb == '0;
      if (!write_beat.exists(key)) begin
        if (!filler)
          tb_error($sformatf("%s far W beat %0d of write %0d was never sent", name, far_beat, k));
      end else begin
        expected = write_beat[key];
        if (!filler && expected.user == beat.user) begin
          w_user_checked++;
          seen_wuser[beat.user] = 1'b1;
        end
        if (!filler && (expected.strb != beat.strb || expected.user != beat.user ||
                        expected.last != beat.last))
          tb_error($sformatf(
                   "%s far W beat %0d of write %0d (%s): strb %h user %h last %0d, expected %h %h %0d",
                   name,
                   far_beat,
                   k,
                   describe(
                       write_request[k]
                   ),
                   beat.strb,
                   beat.user,
                   beat.last,
                   expected.strb,
                   expected.user,
                   expected.last
                   ));
        for (int b = 0; b < 64; b++) begin
          if (!filler && expected.strb[b] && expected.data[8*b+:8] != beat.data[8*b+:8]) begin
            tb_error($sformatf(
                     "%s far W beat %0d of write %0d: byte %0d is %h, expected %h",
                     name,
                     far_beat,
                     k,
                     b,
                     beat.data[8*b+:8],
                     expected.data[8*b+:8]
                     ));
            break;
          end
        end
      end
      if (beat.last != (far_beat == write_request[k].len))
        tb_error($sformatf(
                 "%s far WLAST on beat %0d of write %0d with len %0d",
                 name,
                 far_beat,
                 k,
                 write_request[k].len
                 ));
    end
    if (beat.last) begin
      void'(far_w_order.pop_front());
      far_beat = 0;
    end else far_beat++;
  endfunction

  function automatic void far_b_event();
    int k;
    if (far_b_expect[far_b_id].size() == 0) begin
      tb_error($sformatf("%s far B for id %0d with no write issued", name, far_b_id));
      return;
    end
    k = far_b_expect[far_b_id].pop_front();
    far_b_value[k] = {far_b_resp, far_b_user};
  endfunction

  function automatic void local_b_event();
    int k;
    axi_req_t request;
    longint lines[$];
    if (local_b_expect[loc_b_id].size() == 0) begin
      tb_error($sformatf("%s B for id %0d with no write outstanding", name, loc_b_id));
      return;
    end
    k = local_b_expect[loc_b_id].pop_front();
    request = write_request[k];
    burst_lines(request, lines);

    // Under link loss the far response, if any, is dropped and SLVERR comes instead
    if (loc_b_resp == RESP_SLVERR && allow_loss) begin
      foreach (lines[i]) line_pending[lines[i]]--;
      write_cancelled[k] = 1;
      slverr_writes++;
      foreach (lines[i]) line_unknown[lines[i]] = 1;
      return;
    end

    // A failed exclusive that cd_axm answered itself: OKAY, BUSER zero, never issued
    if (xmon && request.lock && !write_issued.exists(k)) begin
      if (loc_b_resp != RESP_OKAY || loc_b_user != 8'h00)
        tb_error($sformatf("%s exclusive write %0d not issued, B resp %0d user %h, expected OKAY 00",
                           name, k, loc_b_resp, loc_b_user));
      if (xmon_orders) judge_failed(k);
      else if (reservation_holds(request) && !exclusive_unsettled(request))
        tb_error($sformatf("%s exclusive write %0d failed with its reservation held: %s", name, k,
                           describe(request)));
      foreach (lines[i]) line_pending[lines[i]]--;
      write_cancelled[k] = 1;
      exclusive_write_failed++;
      writes_checked++;
      for (int n = 0; n <= request.len; n++) write_beat.delete(longint'(k) * 256 + n);
      return;
    end
    foreach (lines[i]) line_pending[lines[i]]--;
    if (!far_b_value.exists(k)) begin
      tb_error($sformatf(
               "%s B (resp %0d) for write %0d before the far side answered: %s",
               name,
               loc_b_resp,
               k,
               describe(
                   request
               )
               ));
      return;
    end
    begin
      logic [9:0] expected = far_b_value[k];
      if (xmon && request.lock && expected[9:8] == RESP_OKAY) expected[9:8] = RESP_EXOKAY;
      if (loc_b_resp != expected[9:8])
        tb_error($sformatf("%s B of write %0d: resp %0d, expected %0d (far side gave %0d)", name, k,
                           loc_b_resp, expected[9:8], far_b_value[k][9:8]));
      if (loc_b_user != expected[7:0])
        tb_error($sformatf("%s B of write %0d: BUSER %h, far side gave %h", name, k, loc_b_user,
                           expected[7:0]));
      else begin
        b_user_checked++;
        seen_buser[loc_b_user] = 1'b1;
      end
    end
    if (request.lock && loc_b_resp == RESP_EXOKAY) exclusive_write_okay++;
    if (request.lock && loc_b_resp == RESP_OKAY) exclusive_write_failed++;
    if (request.lock && loc_b_resp == RESP_EXOKAY && exclusive_contended.exists(k))
      contended_okay++;
    exclusive_contended.delete(k);

    // Completed writes update the reference memory, except an exclusive the far memory failed.
    // In far order the memory has taken this write already.
    if (xmon_orders) begin
      writes_checked++;
      for (int n = 0; n <= request.len; n++) write_beat.delete(longint'(k) * 256 + n);
      return;
    end
    if (!xmon && far_exclusive && request.lock && loc_b_resp != RESP_EXOKAY) begin
      writes_checked++;
      write_beat.delete(longint'(k) * 256);
      return;
    end
    apply_write(k);
    writes_checked++;
    write_beat.delete(longint'(k) * 256);
  endfunction

  function automatic void local_ar_event();
    bit unsettled;
    int j = local_reads++;
    read_request[j] = loc_ar;
    read_cancelled[j] = 0;
    far_read_count[j] = 0;
    local_read_count[j] = 0;
    read_snapshot[j] = write_count_of(loc_ar, unsettled);
    read_unsettled[j] = unsettled;
    read_issue_cycle[j] = cycle;
    if (xmon && loc_ar.lock) exclusive_reads_open++;
    far_ar_expect[loc_ar.id].push_back(j);
    local_r_expect[loc_ar.id].push_back(j);
  endfunction

  function automatic void far_ar_event();
    int j = take_expected(far_ar, 0);
    if (j < 0) return;
    far_r_expect[far_ar.id].push_back(j);
    if (xmon_orders) far_read_order(j);
    if (xmon && read_request[j].lock) begin
      reserve(read_request[j]);
      if (exclusive_reads_open > 0) exclusive_reads_open--;
    end
    if (!read_cancelled[j]) begin
      longint latency = longint'(far_ar_since) - longint'(read_issue_cycle[j]);
      if (ar_latency_min < 0 || latency < ar_latency_min) ar_latency_min = latency;
      if (latency > ar_latency_max) ar_latency_max = latency;
      ar_latency_sum += latency;
      ar_latency_count++;
    end
  endfunction

  function automatic void far_r_event();
    int j;
    if (far_r_expect[far_r.id].size() == 0) begin
      tb_error($sformatf("%s far R for id %0d with no read issued", name, far_r.id));
      return;
    end
    j = far_r_expect[far_r.id][0];
    far_read_beat[longint'(j)*256+far_read_count[j]] = far_r;
    if (far_r.last != (far_read_count[j] == read_request[j].len))
      tb_error($sformatf(
               "%s far RLAST on beat %0d of read %0d with len %0d",
               name,
               far_read_count[j],
               j,
               read_request[j].len
               ));
    far_read_count[j]++;
    if (far_r.last) void'(far_r_expect[far_r.id].pop_front());
    if (far_r.last && xmon_orders) begin
      far_reads_open--;
      if (read_request[j].lock) far_exclusive_read_open = 0;
    end
  endfunction

  function automatic void check_read_data(int j);
    axi_req_t request = read_request[j];
    bit unsettled;
    longint now = write_count_of(request, unsettled);
    if (read_unsettled[j] || unsettled || now != read_snapshot[j]) return;
    for (int n = 0; n <= request.len; n++) begin
      logic [47:0] address = beat_addr(request, n);
      logic [47:0] base = {address[47:6], 6'b0};
      logic [63:0] lanes = beat_lanes(request, n);
      axi_r_t beat = far_read_beat[longint'(j)*256+n];
      for (int b = 0; b < 64; b++) begin
        if (lanes[b] && beat.data[8*b+:8] != ref_byte(base + 48'(b))) begin
          tb_error($sformatf(
                   "%s read %0d beat %0d byte %0d is %h, reference memory holds %h (%s)",
                   name,
                   j,
                   n,
                   b,
                   beat.data[8*b+:8],
                   ref_byte(
                       base + 48'(b)
                   ),
                   describe(
                       request
                   )
                   ));
          return;
        end
      end
    end
    reads_data_checked++;
  endfunction

  function automatic void local_r_event();
    int j;
    int n;
    longint key;
    if (local_r_expect[loc_r.id].size() == 0) begin
      tb_error($sformatf("%s R for id %0d with no read outstanding", name, loc_r.id));
      return;
    end
    j   = local_r_expect[loc_r.id][0];
    n   = local_read_count[j]++;
    key = longint'(j) * 256 + n;
    if (loc_r.resp == RESP_SLVERR && allow_loss) begin
      read_cancelled[j] = 1;
    end else if (read_cancelled[j]) begin
      tb_error($sformatf(
               "%s R beat %0d of read %0d has resp %0d after an earlier beat took SLVERR",
               name,
               n,
               j,
               loc_r.resp
               ));
    end else if (!far_read_beat.exists(key)) begin
      tb_error($sformatf(
               "%s R beat %0d of read %0d before the far side sent it: %s",
               name,
               n,
               j,
               describe(
                   read_request[j]
               )
               ));
    end else begin
      axi_r_t expected = far_read_beat[key];
      if (xmon && read_request[j].lock && expected.resp == RESP_OKAY) expected.resp = RESP_EXOKAY;
      if (read_request[j].lock && n == 0 && loc_r.resp == RESP_EXOKAY) exclusive_read_okay++;
      if (loc_r.user == expected.user) begin
        r_user_checked++;
        seen_ruser[loc_r.user] = 1'b1;
      end
      if (loc_r.data != expected.data || loc_r.resp != expected.resp || loc_r.user != expected.user)
        tb_error($sformatf(
                 "%s R beat %0d of read %0d: resp %0d user %h, far side gave resp %0d user %h%s",
                 name,
                 n,
                 j,
                 loc_r.resp,
                 loc_r.user,
                 expected.resp,
                 expected.user,
                 loc_r.data != expected.data ? ", data differs" : ""
                 ));
      read_bytes += 64'd1 << read_request[j].size;
    end
    if (loc_r.last != (n == read_request[j].len))
      tb_error($sformatf(
               "%s RLAST %0d on beat %0d of read %0d with len %0d",
               name,
               loc_r.last,
               n,
               j,
               read_request[j].len
               ));
    if (loc_r.last || n == read_request[j].len) begin
      void'(local_r_expect[loc_r.id].pop_front());
      if (read_cancelled[j]) slverr_reads++;
      else begin
        check_read_data(j);
        reads_checked++;
      end
      for (int b = 0; b <= read_request[j].len; b++) far_read_beat.delete(longint'(j) * 256 + b);
    end
  endfunction

  // Reset of the local die: its manager and cd_axs forget every open transaction
  function automatic void local_reset();
    longint lines[$];
    for (int id = 0; id < 256; id++) begin
      foreach (local_b_expect[id][i]) begin
        int k = local_b_expect[id][i];
        write_cancelled[k] = 1;
        burst_lines(write_request[k], lines);
        foreach (lines[n]) begin
          line_pending[lines[n]]--;
          line_unknown[lines[n]] = 1;
        end
      end
      foreach (local_r_expect[id][i]) read_cancelled[local_r_expect[id][i]] = 1;
      local_b_expect[id].delete();
      local_r_expect[id].delete();
    end
    local_bursts = local_aws;
    local_beat = 0;
  endfunction

  // Reset of the far die: its cd_axm and memory drop what they had issued
  function automatic void far_reset();
    for (int id = 0; id < 256; id++) begin
      far_b_expect[id].delete();
      far_r_expect[id].delete();
    end
    far_w_order.delete();
    far_beat = 0;
    far_reads_open = 0;
    far_exclusive_read_open = 0;
    aw_pending = -1;
    ar_pending = -1;
    aw_looked = 0;
    ar_looked = 0;
  endfunction

  // Everything sent has been answered, and nothing is left to arrive at the far side
  function automatic bit drained(bit report);
    bit ok = 1;
    if (far_w_early.size() > 0) begin
      ok = 0;
      if (report) tb_error($sformatf("%s %0d far W beats with no AW", name, far_w_early.size()));
    end
    for (int id = 0; id < 256; id++) begin
      if (local_b_expect[id].size() > 0 || local_r_expect[id].size() > 0) begin
        ok = 0;
        if (report)
          tb_error($sformatf(
                   "%s id %0d still has %0d writes and %0d reads unanswered",
                   name,
                   id,
                   local_b_expect[id].size(),
                   local_r_expect[id].size()
                   ));
        if (report)
          foreach (local_r_expect[id][i])
            $display("NOTE  %s read %0d (%s) has %0d far and %0d local beats", name,
                     local_r_expect[id][i], describe(read_request[local_r_expect[id][i]]),
                     far_read_count[local_r_expect[id][i]], local_read_count[local_r_expect[id][i]]);
      end
      foreach (far_aw_expect[id][i]) begin
        if (!write_cancelled[far_aw_expect[id][i]]) begin
          ok = 0;
          if (report)
            tb_error($sformatf("%s write %0d never reached the far port", name, far_aw_expect[id][i]
                     ));
        end
      end
      foreach (far_ar_expect[id][i]) begin
        if (!read_cancelled[far_ar_expect[id][i]]) begin
          ok = 0;
          if (report)
            tb_error($sformatf("%s read %0d never reached the far port", name, far_ar_expect[id][i]
                     ));
        end
      end
    end
    return ok;
  endfunction

  always @(posedge lclk) begin
    cycle <= cycle + 1;
    if (far_ar_valid === 1'b1 && !far_ar_waiting) far_ar_since = cycle;
    far_ar_waiting <= far_ar_valid === 1'b1 && far_ar_ready !== 1'b1;

    if (xmon_orders) xmon_look();
    if (loc_aw_valid === 1'b1 && loc_aw_ready === 1'b1) local_aw_event();
    if (loc_w_valid === 1'b1 && loc_w_ready === 1'b1) local_w_event();
    if (loc_ar_valid === 1'b1 && loc_ar_ready === 1'b1) local_ar_event();
    if (far_aw_valid === 1'b1 && far_aw_ready === 1'b1) far_aw_event();
    if (far_w_valid === 1'b1 && far_w_ready === 1'b1) far_w_event();
    if (far_ar_valid === 1'b1 && far_ar_ready === 1'b1) far_ar_event();
    if (far_b_valid === 1'b1 && far_b_ready === 1'b1) far_b_event();
    if (far_r_valid === 1'b1 && far_r_ready === 1'b1) far_r_event();
    if (loc_b_valid === 1'b1 && loc_b_ready === 1'b1) local_b_event();
    if (loc_r_valid === 1'b1 && loc_r_ready === 1'b1) local_r_event();
    if (xmon_orders)
      xmon_step(far_aw_valid === 1'b1 && far_aw_ready === 1'b1,
                far_ar_valid === 1'b1 && far_ar_ready === 1'b1);
  end

endmodule
