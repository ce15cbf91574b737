// AXI4 memory subordinate for the manager port, shared by the top-level and cd_axs unit testbenches

module tb_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         xmon_en,
    input  logic [  7:0] awid,
    input  logic [ 47:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awlock,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic [  3:0] awqos,
    input  logic [  3:0] awregion,
    input  logic [  7:0] awuser,
    input  logic         awvalid,
    output logic         awready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    input  logic [  7:0] wuser,
    input  logic         wvalid,
    output logic         wready,
    output logic [  7:0] bid,
    output logic [  1:0] bresp,
    output logic [  7:0] buser,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  7:0] arid,
    input  logic [ 47:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arlock,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic [  3:0] arqos,
    input  logic [  3:0] arregion,
    input  logic [  7:0] aruser,
    input  logic         arvalid,
    output logic         arready,
    output logic [  7:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic [  7:0] ruser,
    output logic         rvalid,
    input  logic         rready,
    output int           errors,
    output int           reads_done,
    output int           writes_done
);

  string name = "mem";

  // Handshake chances in percent and latencies in clk cycles. The defaults are those of the
  // cd_axs unit testbench; the top-level testbench sets its own in tb_top.
  int awready_pct = 70;
  int wready_pct = 75;
  int arready_pct = 70;
  int b_gap_pct = 30;
  int r_gap_pct = 20;
  int write_latency = 0;
  int write_latency_spread = 20;
  int read_latency = 0;

  // Reads among the oldest this many may send the next beat, one ID at a time in order
  int read_interleave = 4;

  // Write responses may leave ahead of older ones of other IDs, picked among this many
  int b_reorder = 1;

  // Chance in percent of SLVERR or DECERR on a read beat and on a write response
  int read_error_pct = 0;
  int write_error_pct = 0;
  int unsigned read_errors_made = 0;
  int unsigned write_errors_made = 0;

  // W beats may arrive ahead of their AW, as AXI4 allows
  bit w_ahead = 0;

  // RUSER drawn at random per beat instead of coded from ID and beat, and BUSER per response
  bit ruser_per_beat = 0;
  bit buser_random = 0;

  // AXI4 exclusive monitor of the memory itself, one reservation per ID. With it off an
  // exclusive read returns OKAY and an exclusive write is done as a normal one.
  bit exclusive_monitor = 0;
  int unsigned exclusive_reads = 0;
  int unsigned exclusive_passed = 0;
  int unsigned exclusive_failed = 0;

  // The unit testbench codes AxUSER, QoS, region, cache, prot and WUSER from ID and address, so
  // the far side can check them here
  bit coded_fields = 1;

  // Address bits that select a line of the image; the unit testbench aliases 128 KiB
  int alias_bits = 17;

  // Progress
  int unsigned r_beats = 0;
  int unsigned read_slverr = 0;
  int unsigned read_decerr = 0;
  int unsigned write_slverr = 0;
  int unsigned write_decerr = 0;
  int unsigned b_overtaken = 0;
  int unsigned r_overtaken = 0;
  longint unsigned last_activity = 0;
  longint unsigned cycle = 0;

  typedef struct {
    logic [7:0]  id;
    logic [47:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    int          beat;
    longint      due;
    logic        lock;
    logic        skip;
  } burst_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
    logic [7:0]   user;
  } beat_t;

  typedef struct {
    logic [7:0] id;
    longint     due;
    logic [1:0] resp;
  } response_t;

  typedef struct {
    logic [47:0] low;
    logic [47:0] high;
  } reservation_t;

  logic [511:0] image[logic [47:0]];
  burst_t write_queue[$];
  beat_t beat_queue[$];
  response_t b_queue[$];
  burst_t read_queue[$];
  reservation_t reservation[logic [7:0]];
  int b_shown = 0;

  // Coded side fields of the unit testbench
  function automatic logic [7:0] coded_user(logic [7:0] id, logic [47:0] address);
    return id ^ address[13:6] ^ address[47:40];
  endfunction

  function automatic bit fields_match(logic [7:0] id, logic [47:0] address, logic [7:0] user,
                                      logic [3:0] qos, logic [3:0] region, logic [3:0] cache,
                                      logic [2:0] prot);
    return user === coded_user(id, address) && qos === (id[3:0] ^ id[7:4]) &&
        region === (address[15:12] ^ address[35:32]) && cache === (address[9:6] ^ address[27:24]) &&
        prot === (address[8:6] ^ address[22:20]);
  endfunction

  // WUSER changes every five beats for odd IDs, RUSER every six beats when ID bit 1 is set
  function automatic logic [7:0] coded_wuser(logic [7:0] id, int beat);
    return id ^ (id[0] ? 8'(beat / 5) : 8'd0);
  endfunction

  function automatic logic [7:0] coded_ruser(logic [7:0] id, int beat);
    return (id + 8'h33) ^ (id[1] ? 8'(beat / 6) : 8'd0);
  endfunction

  function automatic logic [7:0] coded_buser(logic [7:0] id);
    return id ^ 8'hA5;
  endfunction

  // Power-on contents, so reads of unwritten bytes still check something
  function automatic logic [47:0] line_key(logic [47:0] address);
    logic [47:0] key = {address[47:6], 6'b0};
    if (alias_bits > 0) key &= (48'd1 << alias_bits) - 48'd1;
    return key;
  endfunction

  function automatic logic [511:0] init_line(logic [47:0] key);
    logic [511:0] line;
    logic [31:0] index = 32'(key >> 6);
    for (int w = 0; w < 16; w++) line[32*w+:32] = 32'(index * 32'h9E37_79B9) ^ 32'(w * 32'h0101_0101);
    return line;
  endfunction

  function automatic logic [511:0] read_line(logic [47:0] address);
    logic [47:0] key = line_key(address);
    return image.exists(key) ? image[key] : init_line(key);
  endfunction

  // Beat address of an AXI4 burst (AMBA AXI4 specification, burst addressing)
  function automatic logic [47:0] beat_address(burst_t request, int beat);
    longint unsigned bytes = 64'd1 << request.size;
    longint unsigned start = request.addr;
    longint unsigned aligned = (start / bytes) * bytes;
    longint unsigned total = bytes * (request.len + 1);
    longint unsigned low;
    if (request.burst == 2'b00 || beat == 0) return request.addr;
    if (request.burst == 2'b10) begin
      low = (start / total) * total;
      return 48'(low + ((aligned + beat * bytes - low) % total));
    end
    return 48'(aligned + beat * bytes);
  endfunction

  // Bytes a burst may touch, lowest to highest
  function automatic reservation_t burst_range(burst_t request);
    reservation_t range;
    longint unsigned bytes = 64'd1 << request.size;
    range.low  = beat_address(request, 0);
    range.high = range.low;
    for (int n = 0; n <= int'(request.len); n++) begin
      logic [47:0] start = beat_address(request, n);
      logic [47:0] last = 48'((longint'(start) / bytes) * bytes + bytes - 1);
      if (start < range.low) range.low = start;
      if (last > range.high) range.high = last;
    end
    return range;
  endfunction

  // A write that is done clears every reservation it overlaps, its own ID's too
  function automatic void clear_reservations(reservation_t range);
    logic [7:0] holders[$];
    foreach (reservation[id])
      if (range.low <= reservation[id].high && range.high >= reservation[id].low)
        holders.push_back(id);
    foreach (holders[i]) reservation.delete(holders[i]);
  endfunction

  // Decided at the first beat of an exclusive write, which is where it takes effect
  function automatic bit exclusive_holds(burst_t request);
    reservation_t range = burst_range(request);
    if (!reservation.exists(request.id)) return 0;
    return range.low >= reservation[request.id].low && range.high <= reservation[request.id].high;
  endfunction

  function automatic void fail(string text);
    $display("ERROR @%0d %s: %s", cycle, name, text);
    errors++;
  endfunction

  // Match W beats to AWs in order and write the image
  function automatic void retire_writes();
    while (write_queue.size() > 0 && beat_queue.size() > 0) begin
      beat_t beat = beat_queue.pop_front();
      int k = write_queue[0].beat;
      logic [47:0] key = line_key(beat_address(write_queue[0], k));
      logic [511:0] line = read_line(key);
      if (k == 0 && exclusive_monitor) begin
        if (write_queue[0].lock) begin
          write_queue[0].skip = !exclusive_holds(write_queue[0]);
          if (write_queue[0].skip) exclusive_failed++;
          else exclusive_passed++;
        end
        if (!write_queue[0].skip) clear_reservations(burst_range(write_queue[0]));
      end
      for (int b = 0; b < 64; b++) if (beat.strb[b]) line[8*b+:8] = beat.data[8*b+:8];
      if (!write_queue[0].skip) image[key] = line;
      if (coded_fields && beat.strb != '0 && beat.user !== coded_wuser(write_queue[0].id, k))
        fail($sformatf("WUSER %h on beat %0d of id %h", beat.user, k, write_queue[0].id));
      if (beat.last !== (k == int'(write_queue[0].len)))
        fail($sformatf("WLAST %0d on beat %0d of a %0d-beat burst, id %h", beat.last, k,
                       write_queue[0].len + 1, write_queue[0].id));
      if (k == int'(write_queue[0].len)) begin
        response_t response;
        response.id = write_queue[0].id;
        response.due = cycle + write_latency + $urandom_range(write_latency_spread);
        response.resp = exclusive_monitor && write_queue[0].lock && !write_queue[0].skip ? 2'b01 :
            2'b00;
        if (write_error_pct > 0 && chance(write_error_pct)) begin
          response.resp = error_response(write_errors_made);
          write_errors_made++;
        end
        b_queue.push_back(response);
        void'(write_queue.pop_front());
        writes_done++;
      end else write_queue[0].beat = k + 1;
    end
  endfunction

  // The memory shares the reset of the logic in front of it and forgets every transaction
  function automatic void reset();
    write_queue.delete();
    beat_queue.delete();
    b_queue.delete();
    read_queue.delete();
    reservation.delete();
    {awready, wready, arready, bvalid, rvalid} = '0;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // SLVERR and DECERR in turn, so that a short run still sends both kinds
  function automatic logic [1:0] error_response(input int unsigned made);
    return made[0] ? 2'b11 : 2'b10;
  endfunction

  // A due response whose ID has no older one waiting, among the oldest b_reorder
  function automatic int pick_response();
    int due[$];
    for (int i = 0; i < b_queue.size() && i < b_reorder; i++) begin
      bit older = 0;
      for (int j = 0; j < i; j++) if (b_queue[j].id == b_queue[i].id) older = 1;
      if (!older && b_queue[i].due <= cycle) due.push_back(i);
    end
    return due.size() == 0 ? 0 : due[$urandom_range(due.size() - 1)];
  endfunction

  initial begin
    errors = 0;
    reads_done = 0;
    writes_done = 0;
    {awready, wready, arready, bvalid, rvalid} = '0;
    {bid, bresp, buser} = '0;
    {rid, rdata, rresp, rlast, ruser} = '0;
  end

  initial begin
    forever begin
      bit b_done;
      bit r_done;
      int b_slot;
      burst_t request;
      int candidates;
      int pick;
      int k;
      @(posedge clk);
      cycle++;
      if (rst_n !== 1'b1) begin
        reset();
        continue;
      end

      // Requests and write data
      if (awvalid === 1'b1 && awready) begin
        request = '{awid, awaddr, awlen, awsize, awburst, 0, 0, awlock, 0};
        if (coded_fields && !fields_match(awid, awaddr, awuser, awqos, awregion, awcache, awprot))
          fail($sformatf("AW fields of id %h addr %h not carried", awid, awaddr));
        if (xmon_en === 1'b1 && awlock) fail("exclusive write reached memory with the monitor on");
        write_queue.push_back(request);
        last_activity = cycle;
      end
      if (wvalid === 1'b1 && wready) begin
        beat_queue.push_back('{wdata, wstrb, wlast, wuser});
        last_activity = cycle;
      end
      if (arvalid === 1'b1 && arready) begin
        request = '{arid, araddr, arlen, arsize, arburst, 0, cycle + read_latency, arlock, 0};
        if (coded_fields && !fields_match(arid, araddr, aruser, arqos, arregion, arcache, arprot))
          fail($sformatf("AR fields of id %h addr %h not carried", arid, araddr));
        if (xmon_en === 1'b1 && arlock) fail("exclusive read reached memory with the monitor on");
        if (exclusive_monitor && arlock) begin
          reservation[arid] = burst_range(request);
          exclusive_reads++;
        end
        read_queue.push_back(request);
        last_activity = cycle;
      end
      b_done = bvalid && bready === 1'b1;
      r_done = rvalid && rready === 1'b1;
      retire_writes();
      #0.2;

      awready = chance(awready_pct);
      arready = chance(arready_pct);
      wready  = chance(wready_pct) && (w_ahead || write_queue.size() > beat_queue.size());

      // Write responses in completion order unless b_reorder lets a younger one go first
      if (b_done) b_queue.delete(b_shown);
      if (!bvalid || b_done) begin
        b_slot = b_reorder > 1 ? pick_response() : 0;
        if (b_queue.size() > 0 && b_queue[b_slot].due <= cycle && !chance(b_gap_pct)) begin
          b_shown = b_slot;
          bid = b_queue[b_slot].id;
          bresp = b_queue[b_slot].resp;
          buser = buser_random ? 8'($urandom) : coded_buser(b_queue[b_slot].id);
          bvalid = 1'b1;
          if (b_slot > 0) b_overtaken++;
          if (bresp == 2'b10) write_slverr++;
          if (bresp == 2'b11) write_decerr++;
        end else bvalid = 1'b0;
      end

      // Read data; a read whose ID has an older read waiting yields to the oldest
      if (r_done) r_beats++;
      if (!rvalid || r_done) begin
        candidates = read_queue.size() < read_interleave ? read_queue.size() : read_interleave;
        rvalid = 1'b0;
        if (candidates > 0 && !chance(r_gap_pct)) begin
          pick = $urandom_range(candidates - 1);
          for (int i = 0; i < pick; i++) if (read_queue[i].id == read_queue[pick].id) pick = 0;
          if (read_queue[pick].due <= cycle) begin
            k = read_queue[pick].beat;
            rid = read_queue[pick].id;
            rdata = read_line(beat_address(read_queue[pick], k));
            rresp = exclusive_monitor && read_queue[pick].lock ? 2'b01 : 2'b00;
            if (read_error_pct > 0 && chance(read_error_pct)) begin
              rresp = error_response(read_errors_made);
              read_errors_made++;
            end
            if (rresp == 2'b10) read_slverr++;
            if (rresp == 2'b11) read_decerr++;
            if (pick > 0) r_overtaken++;
            rlast = k == int'(read_queue[pick].len);
            ruser = ruser_per_beat ? 8'($urandom) : coded_ruser(read_queue[pick].id, k);
            rvalid = 1'b1;
            if (rlast) begin
              read_queue.delete(pick);
              reads_done++;
            end else read_queue[pick].beat = k + 1;
          end
        end
      end
    end
  end

endmodule
