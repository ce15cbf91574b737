// Unit testbench of cd_stm_tx: directed cut-packet and quiet-time timing at
// the stream port, and random packets through the segment stager and the
// message builder

module tb_cd_stm;

  localparam int SLOT_W = 128;
  localparam int WATCHDOG = 20000;

  bit clk;
  bit lrst_n;
  int seed;
  int errors;
  longint cycle;
  string test_case;

  always #1 clk = ~clk;

  // Stream port
  logic stm_flush;
  logic stm_block;
  logic [7:0] cfg_st_flush;
  logic [511:0] s_tdata;
  logic [63:0] s_tkeep;
  logic s_tlast;
  logic [7:0] s_tid;
  logic [7:0] s_tdest;
  logic [7:0] s_tuser;
  logic s_tvalid;
  wire s_tready;

  // Packer side
  wire st_valid;
  wire [511:0] st_data;
  wire [2:0] st_cnt;
  wire st_last;
  wire [6:0] st_len;
  logic st_ready;
  wire next_valid;
  wire [511:0] next_data;
  wire [2:0] next_cnt;
  wire next_last;
  wire [6:0] next_len;
  logic next_ready;
  wire tx_busy;

  cd_stm_tx u_tx (
      .lclk                 (clk),
      .lrst_n               (lrst_n),
      .stm_flush            (stm_flush),
      .stm_block            (stm_block),
      .cfg_st_flush         (cfg_st_flush),
      .s_axis_tdata         (s_tdata),
      .s_axis_tkeep         (s_tkeep),
      .s_axis_tlast         (s_tlast),
      .s_axis_tid           (s_tid),
      .s_axis_tdest         (s_tdest),
      .s_axis_tuser         (s_tuser),
      .s_axis_tvalid        (s_tvalid),
      .s_axis_tready        (s_tready),
      .stm_pck_st_valid     (st_valid),
      .stm_pck_st_data      (st_data),
      .stm_pck_st_cnt       (st_cnt),
      .stm_pck_st_last      (st_last),
      .stm_pck_st_len       (st_len),
      .pck_stm_st_ready     (st_ready),
      .stm_pck_st_next_valid(next_valid),
      .stm_pck_st_next_data (next_data),
      .stm_pck_st_next_cnt  (next_cnt),
      .stm_pck_st_next_last (next_last),
      .stm_pck_st_next_len  (next_len),
      .pck_stm_st_next_ready(next_ready),
      .tx_busy              (tx_busy)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Port model. A TID that was open when the link was lost discards its beats
  // up to and including its closing beat. Any other beat is delivered, and no
  // such beat may pass the port while it is flushing or blocked.

  typedef struct {
    logic [7:0]   tid;
    logic [511:0] data[$];
    logic [63:0]  keep[$];
  } pkt_t;

  bit model_open[256];
  bit model_discard[256];
  pkt_t model_cur[256];
  pkt_t expect_q[$];
  int dropped_beats;
  int held_cycles;
  bit flush_q;
  bit port_took;

  // Every beat taken at the port, in order, with the quiet cycles before it
  // was first offered. Beats of the same TID that are not dropped wait in
  // take_order until their segment is parsed.
  typedef struct {
    logic [23:0] key;
    bit          dropped;
    longint      quiet;
  } take_t;

  take_t takes[$];
  int take_order[256][$];
  int early_ends[$];
  bit offering;
  longint offer_cycle;
  longint last_take_cycle;

  function automatic int quiet_limit();
    return (cfg_st_flush == 8'd0) ? 1 : int'(cfg_st_flush);
  endfunction

  // A segment that ends before TLAST and 16 beats must be followed by a beat
  // of another key, a dropped beat, or a beat offered after the quiet time
  function automatic void check_early_end(input int index);
    take_t next;
    next = takes[index+1];
    if (!next.dropped && next.key == takes[index].key && next.quiet < quiet_limit()) begin
      $display("ERROR cycle %0d: segment ended at beat %0d although the next beat followed %0d quiet cycles later",
               cycle, index, next.quiet);
      errors++;
    end
  endfunction

  function automatic void record_take(input bit dropped);
    take_t entry;
    entry.key = {s_tuser, s_tdest, s_tid};
    entry.dropped = dropped;
    entry.quiet = offer_cycle - last_take_cycle - 1;
    last_take_cycle = cycle;
    takes.push_back(entry);
    if (!dropped) take_order[s_tid].push_back(takes.size() - 1);
    foreach (early_ends[i]) begin
      if (early_ends[i] == takes.size() - 2) check_early_end(early_ends[i]);
    end
    early_ends = early_ends.find(x) with (x != takes.size() - 2);
  endfunction

  always @(posedge clk) begin
    if (!lrst_n) begin
      foreach (model_open[t]) begin
        model_open[t] = 1'b0;
        model_discard[t] = 1'b0;
      end
      flush_q <= 1'b0;
      offering = 1'b0;
      last_take_cycle = 0;
    end else begin
      flush_q <= stm_flush;
      port_took = s_tvalid && s_tready;

      // A beat waiting at a closed port is not offered yet
      if (s_tvalid && !offering && (s_tready || !(stm_flush || stm_block))) begin
        offering = 1'b1;
        offer_cycle = cycle;
      end
      if (port_took) offering = 1'b0;

      if (stm_flush && !flush_q) begin
        foreach (take_order[t]) take_order[t].delete();
        early_ends.delete();
        foreach (model_open[t]) begin
          if (model_open[t]) begin
            model_discard[t] = 1'b1;
            model_open[t] = 1'b0;
            model_cur[t].data.delete();
            model_cur[t].keep.delete();
          end
        end
      end

      // The case under test: the closing beat of a cut packet sits in the
      // input register while the next packet of its TID waits at the port
      if (s_tvalid && (stm_flush || stm_block) && !model_discard[s_tid] &&
          u_tx.tx_in_valid_s1 && u_tx.tx_in_tlast_s1 && u_tx.tx_drop_beat &&
          u_tx.tx_in_tid_s1 == s_tid) begin
        held_cycles++;
      end

      if (s_tvalid && s_tready) begin
        record_take(model_discard[s_tid]);
        if (model_discard[s_tid]) begin
          dropped_beats++;
          if (s_tlast) model_discard[s_tid] = 1'b0;
        end else begin
          if (stm_flush || stm_block) begin
            $display("ERROR cycle %0d: TID %0d beat taken while the port is closed", cycle, s_tid);
            errors++;
          end
          model_cur[s_tid].tid = s_tid;
          model_cur[s_tid].data.push_back(s_tdata);
          model_cur[s_tid].keep.push_back(s_tkeep);
          model_open[s_tid] = !s_tlast;
          if (s_tlast) begin
            expect_q.push_back(model_cur[s_tid]);
            model_cur[s_tid].data.delete();
            model_cur[s_tid].keep.delete();
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packer side: slots of every message from both lanes, parsed into packets

  logic [SLOT_W-1:0] msg_slots[$];
  pkt_t rx_cur[256];
  int packets_ok;
  int joins;

  task automatic take_beat(input logic [511:0] data, input logic [2:0] cnt, input logic last);
    logic [SLOT_W-1:0] hdr;
    int beats;
    bit side, pkt_last;
    int nside;
    for (int i = 0; i < int'(cnt); i++) msg_slots.push_back(data[i*SLOT_W+:SLOT_W]);
    if (!last) return;
    hdr = msg_slots[0];
    beats = int'(hdr[35:32]) + 1;
    side = hdr[36];
    pkt_last = hdr[37];
    nside = side ? (beats + 1) / 2 : 0;
    if (hdr[7:0] != 8'h06 || msg_slots.size() != 1 + nside + 4 * beats) begin
      $display("ERROR cycle %0d: bad ST message, opcode %0h, %0d slots for %0d beats", cycle,
               hdr[7:0], msg_slots.size(), beats);
      errors++;
    end else begin
      check_segment(hdr[15:8], beats, pkt_last);
      rx_cur[hdr[15:8]].tid = hdr[15:8];
      for (int b = 0; b < beats; b++) begin
        logic [511:0] beat;
        for (int s = 0; s < 4; s++) beat[s*SLOT_W+:SLOT_W] = msg_slots[1+nside+4*b+s];
        rx_cur[hdr[15:8]].data.push_back(beat);
        rx_cur[hdr[15:8]].keep.push_back(side ? msg_slots[1+b/2][64*(b%2)+:64] : '1);
      end
      for (int b = beats; b < 2 * nside; b++) begin
        if (msg_slots[1+b/2][64*(b%2)+:64] != '0) begin
          $display("ERROR cycle %0d: side slot lane %0d past the last beat is not zero", cycle, b);
          errors++;
        end
      end
      if (pkt_last) begin
        check_packet(rx_cur[hdr[15:8]]);
        rx_cur[hdr[15:8]].data.delete();
        rx_cur[hdr[15:8]].keep.delete();
      end
    end
    msg_slots.delete();
  endtask

  // No segment holds a beat that was offered after the quiet time, and one
  // that ends early is checked against the beat taken after its last beat
  int seg_sizes[17];

  task automatic check_segment(input logic [7:0] tid, input int beats, input bit pkt_last);
    int index;
    if (take_order[tid].size() < beats) begin
      $display("ERROR cycle %0d: TID %0d segment of %0d beats, only %0d taken", cycle, tid,
               beats, take_order[tid].size());
      errors++;
      take_order[tid].delete();
      return;
    end
    seg_sizes[beats]++;
    for (int b = 0; b < beats; b++) begin
      index = take_order[tid].pop_front();
      if (b > 0 && takes[index].quiet >= quiet_limit()) begin
        $display("ERROR cycle %0d: TID %0d segment beat %0d was offered %0d quiet cycles after the one before",
                 cycle, tid, b, takes[index].quiet);
        errors++;
      end
    end
    if (!pkt_last && beats < 16) begin
      if (index + 1 < takes.size()) check_early_end(index);
      else early_ends.push_back(index);
    end
  endtask

  task automatic check_packet(input pkt_t got);
    pkt_t exp;
    int   index;
    index = -1;
    foreach (expect_q[i]) begin
      if (index < 0 && expect_q[i].tid == got.tid) index = i;
    end
    if (index < 0) begin
      $display("ERROR cycle %0d: unexpected packet of TID %0d", cycle, got.tid);
      errors++;
      return;
    end
    exp = expect_q[index];
    expect_q.delete(index);
    if (exp.data.size() != got.data.size()) begin
      $display("ERROR cycle %0d: TID %0d packet of %0d beats, expected %0d", cycle, got.tid,
               got.data.size(), exp.data.size());
      errors++;
      return;
    end
    foreach (exp.data[b]) begin
      if (exp.data[b] !== got.data[b] || exp.keep[b] !== got.keep[b]) begin
        $display("ERROR cycle %0d: TID %0d packet beat %0d differs", cycle, got.tid, b);
        errors++;
        return;
      end
    end
    packets_ok++;
  endtask

  // A started message must not drop valid. Ready is high in ready_pct
  // percent of cycles, and next_ready only beside ready, as from cd_pck.
  bit rx_open;
  int ready_pct = 80;
  int next_pct = 50;
  int boundary_gaps;
  bit last_taken;

  always @(posedge clk) begin
    if (stm_flush) begin
      msg_slots.delete();
      rx_open <= 1'b0;
    end
    last_taken <= 1'b0;
    if (lrst_n && !stm_flush) begin
      if (rx_open && !st_valid) begin
        $display("ERROR cycle %0d: valid dropped inside a message", cycle);
        errors++;
      end
      if (last_taken && !st_valid && tx_busy) boundary_gaps++;
      if (st_valid && st_ready) begin
        take_beat(st_data, st_cnt, st_last);
        rx_open <= !st_last;
        last_taken <= st_last;
        if (next_valid && next_ready) begin
          joins++;
          take_beat(next_data, next_cnt, next_last);
          rx_open <= !next_last;
          last_taken <= next_last;
        end
      end
    end
    st_ready   <= ($urandom % 100) < ready_pct;
    next_ready <= ($urandom % 100) < next_pct;
  end

  // ---------------------------------------------------------------------------
  // Stimulus, driven at the falling edge. The port model samples the
  // handshake at the rising edge and reports it in port_took.

  task automatic send_beat(input logic [7:0] tid, input bit last);
    s_tdata  = {16{$urandom}};
    s_tkeep  = '1;
    s_tlast  = last;
    s_tid    = tid;
    s_tdest  = 8'h21;
    s_tuser  = 8'h00;
    s_tvalid = 1'b1;
    do @(negedge clk); while (!port_took);
    s_tvalid = 1'b0;
  endtask

  task automatic send_packet(input logic [7:0] tid, input int beats);
    for (int b = 0; b < beats; b++) send_beat(tid, b == beats - 1);
  endtask

  // Random packets on four TIDs, their beats interleaved, so segments close at
  // TLAST, at 16 beats, on a key change and after the quiet time. TKEEP is
  // all ones in half of the packets, so some segments carry side slots and
  // some do not.
  task automatic send_random(input int packets);
    int left[4];
    bit sparse[4];
    int started;
    started = 0;
    foreach (left[t]) left[t] = 0;
    while (started < packets || left[0] + left[1] + left[2] + left[3] != 0) begin
      int t;
      t = $urandom % 4;
      if (left[t] == 0) begin
        if (started == packets) continue;
        left[t] = 1 + $urandom % 24;
        sparse[t] = $urandom % 2;
        started++;
      end
      s_tdata  = {16{$urandom}};
      s_tkeep  = sparse[t] ? {$urandom, $urandom} : '1;
      s_tlast  = (left[t] == 1);
      s_tid    = 8'(16 + t);
      s_tdest  = 8'(t);
      s_tuser  = 8'h00;
      s_tvalid = 1'b1;
      do @(negedge clk); while (!port_took);
      s_tvalid = 1'b0;
      left[t]--;
      if ($urandom % 8 == 0) repeat ($urandom % 12) @(negedge clk);
    end
  endtask

  // Packer stalls in a background loop until stall_stop is set
  bit stall_stop;
  bit stall_active;

  task automatic stall_packer(input int stall_min, input int stall_max, input int run_min,
                              input int run_max);
    stall_active = 1'b1;
    while (!stall_stop) begin
      ready_pct = 0;
      repeat (stall_min + $urandom % (stall_max - stall_min + 1)) @(negedge clk);
      ready_pct = 100;
      repeat (run_min + $urandom % (run_max - run_min + 1)) @(negedge clk);
    end
    stall_active = 1'b0;
  endtask

  // Quiet time against a full descriptor queue: single beats of one packet
  // with 38 to 70 quiet cycles between them, while the packer stalls long
  // enough for closed segments to fill the queue. A beat then waits in the
  // input register and the next one is offered behind it after the quiet time.
  int queue_full_waits;

  always @(posedge clk) begin
    if (lrst_n && u_tx.tx_in_valid_s1 && !u_tx.desc_in_ready && offering &&
        offer_cycle - last_take_cycle - 1 >= quiet_limit())
      queue_full_waits++;
  end

  task automatic send_sparse(input logic [7:0] tid, input int beats);
    for (int b = 0; b < beats; b++) begin
      send_beat(tid, b == beats - 1);
      repeat (38 + $urandom % 33) @(negedge clk);
    end
  endtask

  // Quiet time against a full stage: long packets at full rate while the
  // packer stalls, so the next beat waits in the input register
  int stage_wait;
  int stage_wait_max;

  always @(posedge clk) begin
    if (lrst_n && u_tx.tx_in_valid_s1 && !u_tx.stg_room) stage_wait <= stage_wait + 1;
    else stage_wait <= 0;
    if (stage_wait > stage_wait_max) stage_wait_max <= stage_wait;
  end

  // A packet of TID tid is cut by a link loss once every packet before it
  // has been delivered. Its closing beat is taken as a
  // drop, and the first beat of the next packet of that TID follows it at
  // once, while the port is still flushing.
  task automatic cut_and_follow(input logic [7:0] tid, input int hold);
    send_beat(tid, 1'b0);
    send_beat(tid, 1'b0);
    while (expect_q.size() != 0) @(negedge clk);
    repeat (8) @(negedge clk);
    stm_flush = 1'b1;
    repeat (4) @(negedge clk);
    send_beat(tid, 1'b1);
    fork
      begin
        send_beat(tid, 1'b0);
      end
      begin
        repeat (hold) @(negedge clk);
        stm_flush = 1'b0;
      end
    join
    send_beat(tid, 1'b1);
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_case)) test_case = "port_hold";
    void'($urandom(seed));
    $display("tb_cd_stm: case %s seed %0d", test_case, seed);
    errors = 0;
    packets_ok = 0;
    joins = 0;
    held_cycles = 0;
    dropped_beats = 0;
    stm_flush = 1'b0;
    stm_block = 1'b0;
    cfg_st_flush = 8'd255;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = 1'b0;
    s_tid = '0;
    s_tdest = '0;
    s_tuser = '0;
    lrst_n = 1'b0;
    repeat (4) @(negedge clk);
    lrst_n = 1'b1;
    repeat (4) @(negedge clk);

    case (test_case)
      "port_hold": begin
        send_packet(8'd3, 5);
        cut_and_follow(8'd5, 6);
        send_packet(8'd9, 17);
        cut_and_follow(8'd200, 3);
        for (int n = 0; n < 20; n++) send_packet(8'($urandom % 4), 1 + $urandom % 20);
      end
      "quiet_queue_full": begin
        cfg_st_flush = 8'd32;
        stall_stop = 1'b0;
        fork
          stall_packer(900, 1400, 100, 300);
        join_none
        send_sparse(8'd3, 48);
        stall_stop = 1'b1;
      end
      "quiet_held_beat": begin
        cfg_st_flush = 8'd32;
        stall_stop = 1'b0;
        fork
          stall_packer(100, 160, 150, 300);
        join_none
        for (int n = 0; n < 3; n++) send_packet(8'd0, 200 + $urandom % 201);
        stall_stop = 1'b1;
      end
      "random": begin
        cfg_st_flush = 8'd6;
        ready_pct = 100;
        next_pct = 100;
        send_random(150);
        ready_pct = 70;
        next_pct = 60;
        send_random(150);
        ready_pct = 100;
        next_pct = 0;
        send_random(100);
      end
      default: begin
        $display("ERROR: unknown case %s", test_case);
        errors++;
      end
    endcase

    wait (!stall_active);
    repeat (400) @(posedge clk);
    $display("packets delivered %0d, beats dropped %0d, held cycles %0d, joined beats %0d",
             packets_ok, dropped_beats, held_cycles, joins);
    $write("segments by beats:");
    for (int n = 1; n <= 16; n++) if (seg_sizes[n] != 0) $write(" %0d:%0d", n, seg_sizes[n]);
    $display("");
    $display("cycles without a beat right after a last beat while busy: %0d", boundary_gaps);
    if (expect_q.size() != 0) begin
      $display("ERROR: %0d packets never delivered", expect_q.size());
      errors++;
    end
    if (test_case == "port_hold") begin
      if (held_cycles == 0) begin
        $display("ERROR: the next packet never waited behind a closing beat");
        errors++;
      end
      if (dropped_beats != 2) begin
        $display("ERROR: %0d beats dropped, expected the 2 closing beats", dropped_beats);
        errors++;
      end
    end else if (test_case == "quiet_queue_full") begin
      $display("cycles a late beat waited behind a full descriptor queue: %0d", queue_full_waits);
      if (queue_full_waits == 0) begin
        $display("ERROR: no beat after the quiet time ever waited for the descriptor queue");
        errors++;
      end
    end else if (test_case == "quiet_held_beat") begin
      $display("longest wait of a beat behind the stage: %0d cycles", stage_wait_max);
      if (stage_wait_max <= quiet_limit()) begin
        $display("ERROR: no beat waited behind the stage for longer than the quiet time");
        errors++;
      end
    end else if (joins == 0) begin
      $display("ERROR: no next beat was ever taken");
      errors++;
    end
    if (tx_busy) begin
      $display("ERROR: stream transmit not idle at the end");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG * 4);
    $display("ERROR: watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
