// Width switches at the transmit lanes: idle beats around the switch SYNC

localparam int SWITCH_IDLE_BEFORE = 16;
localparam int SWITCH_IDLE_AFTER = 6;

// Width policy settings: WINDOW, then X8 30, X4 12 and BACKLOG 80 slots
localparam int SWITCH_WINDOW = 512;
localparam logic [31:0] SWITCH_THRESHOLDS = 32'h0050_0C1E;
localparam int SWITCH_BACKLOG = int'(SWITCH_THRESHOLDS[23:16]);

// A backlog return can wait for a switch still under way (up to 128 cycles after the queue fell
// below BACKLOG right after a narrowing to x4), so we look that far back with room to spare. A
// narrowing after a backlog needs a whole window that the backlog restarted, and we allow the
// switch and the register read some more.
localparam int SWITCH_BACKLOG_LEAD = 320;
localparam int SWITCH_NARROW_LAG = SWITCH_WINDOW + 128;

// One width switch of one direction. Cycles are the lane monitors' own.
typedef struct {
  longint unsigned lm_start;
  longint unsigned lm_end;
  logic [7:0] lm_seq;
  bit after_lm;
  longint unsigned sync;
  int old_width;
  int new_width;
  int sync_lanes;
  int zero_lanes;
  longint join_sync;
  int idle_before;
  int idle_after;
  bit left_data;
  logic [7:0] next_type;
  logic [7:0] next_seq;
  longint queued_before;
  real load_before;
  bit light_load;
} switch_record_t;

bit switch_watch = 0;
bit switch_trace = 0;
switch_record_t switch_log[2][$];

// Raw lane words and power states of the last cycles, by lane monitor cycle
logic [575:0] switch_raw[2][8];
logic [35:0] switch_ack[2][8];
longint unsigned switch_done[2] = '{0, 0};

// Per direction state
int switch_width[2] = '{16, 16};
bit switch_open[2] = '{0, 0};
switch_record_t switch_now[2];
longint unsigned switch_flit_start[2] = '{0, 0};
longint unsigned switch_flit_end[2] = '{0, 0};
logic [7:0] switch_flit_type[2];
logic [7:0] switch_flit_seq[2];
int switch_last_beat[2] = '{-1, -1};
longint switch_join[2] = '{-1, -1};
int switch_trace_left[2] = '{0, 0};

// Slots queued at each transmitting die as far as the ports show it: a 16-beat segment (65 slots,
// every packet here is whole KiB with all bytes kept) counts from its first beat at s_axis, and
// leaves as the lane monitor sees its slots go out in new data flits. That is never less than
// the backlog cd_pck counts, so a return to x16 without it above BACKLOG has no cause.
longint switch_queued[2] = '{0, 0};
longint switch_queued_ring[2][512];
longint unsigned switch_backlog_last[2] = '{0, 0};
int switch_segment_beat[2] = '{0, 0};
longint unsigned switch_slots_in[2] = '{0, 0};
longint unsigned switch_slots_base[2] = '{0, 0};

// Load flits (data flits without a width LM) per direction by cycle, for the window in front of
// each switch. The load is known to stay under 1.5 times X8 only while a phase of this test
// sends packets at a gap.
int unsigned switch_load_ring[2][1024];
bit switch_light_load = 0;

function automatic longint unsigned switch_stream_slots_out(bit from_b);
  if (from_b)
    return lane_ba.mon.slots_used - longint'(lane_ba.mon.lm_flits) -
        longint'(lane_ba.mon.release_lms);
  return lane_ab.mon.slots_used - longint'(lane_ab.mon.lm_flits) -
      longint'(lane_ab.mon.release_lms);
endfunction

function automatic int unsigned switch_load_flits(bit from_b);
  if (from_b) return lane_ba.mon.data_flits - lane_ba.mon.lm_flits - lane_ba.mon.lm_replayed;
  return lane_ab.mon.data_flits - lane_ab.mon.lm_flits - lane_ab.mon.lm_replayed;
endfunction

function automatic longint switch_queued_peak(bit from_b, longint unsigned first,
                                              longint unsigned last);
  longint peak = 0;
  for (longint unsigned c = first; c <= last; c++)
    if (switch_queued_ring[from_b][c%512] > peak) peak = switch_queued_ring[from_b][c%512];
  return peak;
endfunction

function automatic void switch_watch_start();
  for (int d = 0; d < 2; d++) begin
    switch_log[d].delete();
    switch_open[d] = 0;
    switch_done[d] = d == 0 ? lane_ab.mon.cycle : lane_ba.mon.cycle;
    switch_width[d] = d == 0 ? lane_ab.mon.link_width : lane_ba.mon.link_width;
    switch_last_beat[d] = -1;
    switch_join[d] = -1;
    switch_trace_left[d] = 0;
    switch_queued[d] = 0;
    switch_backlog_last[d] = 0;
    switch_segment_beat[d] = 0;
    switch_slots_in[d] = 0;
    switch_slots_base[d] = switch_stream_slots_out(d[0]);
    for (int c = 0; c < 512; c++) switch_queued_ring[d][c] = 0;
    for (int c = 0; c < 1024; c++) switch_load_ring[d][c] = switch_load_flits(d[0]);
  end
  switch_light_load = 0;
  switch_trace = $test$plusargs("SWITCH_TRACE");
  switch_watch = 1;
endfunction

// One lane as a letter: e not in P0, S SYNC, F flit word, i idle word, ? non-zero word in an
// idle beat, z unscrambled zero, - anything else (training words, a lane not in data mode)
function automatic string switch_lane_letters(bit from_b, logic [575:0] raw, logic [35:0] ack,
                                              int valid_mask, int beat, logic [31:0] words[16]);
  string letters = "";
  for (int l = 0; l < 16; l++) begin
    int p = from_b ? lane_ba.mon.logical_to_physical[l] : lane_ab.mon.logical_to_physical[l];
    string letter;
    if (ack[2*p+:2] != 2'd0) letter = "e";
    else if (raw[32*p+:32] == 32'h3C5A_A5C3) letter = "S";
    else if (valid_mask[l] && beat >= 0) letter = "F";
    else if (valid_mask[l] && words[l] == 32'h0) letter = "i";
    else if (valid_mask[l]) letter = "?";
    else if (raw[32*p+:32] == 32'h0) letter = "z";
    else letter = "-";
    letters = {letters, letter};
  end
  return letters;
endfunction

function automatic void switch_watch_stop();
  switch_watch = 0;
endfunction

function automatic void switch_close(bit from_b, bit left_data, logic [7:0] next_type,
                                     logic [7:0] next_seq);
  switch_now[from_b].left_data = left_data;
  switch_now[from_b].next_type = next_type;
  switch_now[from_b].next_seq = next_seq;
  switch_log[from_b].push_back(switch_now[from_b]);
  switch_open[from_b] = 0;
endfunction

// One lane monitor cycle, two cycles after the monitor recorded it
function automatic void switch_cycle(bit from_b, longint unsigned stamp);
  logic [575:0] raw = switch_raw[from_b][stamp%8];
  logic [35:0] ack = switch_ack[from_b][stamp%8];
  int index = int'(stamp % 128);
  int beat;
  int valid_mask = 0;
  int sync_lanes = 0;
  int zero_lanes = 0;
  bit restart;
  bit reseed;
  logic [31:0] words[16];
  if (from_b) begin
    if (lane_ba.mon.history[index].stamp != stamp) return;
    restart = lane_ba.mon.history[index].restart;
    reseed = lane_ba.mon.history[index].reseed;
    beat = lane_ba.mon.history[index].tx_beat;
    for (int l = 0; l < 16; l++) begin
      words[l] = lane_ba.mon.history[index].word[l];
      if (lane_ba.mon.history[index].valid[l]) valid_mask[l] = 1'b1;
    end
  end else begin
    if (lane_ab.mon.history[index].stamp != stamp) return;
    restart = lane_ab.mon.history[index].restart;
    reseed = lane_ab.mon.history[index].reseed;
    beat = lane_ab.mon.history[index].tx_beat;
    for (int l = 0; l < 16; l++) begin
      words[l] = lane_ab.mon.history[index].word[l];
      if (lane_ab.mon.history[index].valid[l]) valid_mask[l] = 1'b1;
    end
  end
  for (int l = 0; l < 16; l++) begin
    int p = from_b ? lane_ba.mon.logical_to_physical[l] : lane_ab.mon.logical_to_physical[l];
    if (ack[2*p+:2] != 2'd0) continue;
    if (raw[32*p+:32] == 32'h3C5A_A5C3) begin
      sync_lanes++;
      if (!reseed && !restart && l >= switch_width[from_b] && switch_join[from_b] < 0)
        switch_join[from_b] = longint'(stamp);
    end else if (raw[32*p+:32] == 32'h0) zero_lanes++;
  end

  if (switch_trace && (switch_trace_left[from_b] > 0 || switch_open[from_b])) begin
    tb_note($sformatf("switch %s %0d %s beat %0d", from_b ? "B->A" : "A->B", stamp,
                      switch_lane_letters(from_b, raw, ack, valid_mask, beat, words), beat));
    if (switch_trace_left[from_b] > 0) switch_trace_left[from_b]--;
  end

  // Training or wake: data starts at the trained width
  if (restart) begin
    if (switch_open[from_b]) switch_close(from_b, 1, 8'h00, 8'h00);
    switch_width[from_b] = from_b ? lane_ba.mon.history[index].sync_width :
        lane_ab.mon.history[index].sync_width;
    switch_last_beat[from_b] = -1;
    switch_join[from_b] = -1;
    return;
  end

  // Switch SYNC
  if (reseed) begin
    switch_record_t entry;
    if (switch_open[from_b]) switch_close(from_b, 0, 8'h00, 8'h00);
    entry.lm_start = switch_flit_start[from_b];
    entry.lm_end = switch_flit_end[from_b];
    entry.lm_seq = switch_flit_seq[from_b];
    entry.after_lm = switch_flit_type[from_b][1:0] == 2'd1 &&
        (from_b ? lane_ba.mon.lm_width[switch_flit_seq[from_b]] :
                  lane_ab.mon.lm_width[switch_flit_seq[from_b]]) != 0;
    entry.sync = stamp;
    entry.old_width = switch_width[from_b];
    entry.new_width = sync_lanes;
    entry.sync_lanes = sync_lanes;
    entry.zero_lanes = zero_lanes;
    entry.join_sync = switch_join[from_b];
    entry.idle_before = int'(stamp - switch_flit_end[from_b]) - 1;
    entry.idle_after = 0;
    entry.queued_before = switch_queued_peak(from_b, entry.lm_start - SWITCH_BACKLOG_LEAD,
                                             entry.lm_start);
    begin
      int unsigned flits_ab = switch_load_ring[0][entry.lm_start%1024] -
          switch_load_ring[0][(entry.lm_start-SWITCH_WINDOW)%1024];
      int unsigned flits_ba = switch_load_ring[1][entry.lm_start%1024] -
          switch_load_ring[1][(entry.lm_start-SWITCH_WINDOW)%1024];
      entry.load_before = policy_load(flits_ab, flits_ba, SWITCH_WINDOW);
    end
    entry.light_load = switch_light_load;
    switch_now[from_b] = entry;
    switch_open[from_b] = 1;
    switch_width[from_b] = sync_lanes >= 16 ? 16 : sync_lanes >= 8 ? 8 : 4;
    switch_join[from_b] = -1;
    switch_last_beat[from_b] = -1;
    return;
  end

  if (!valid_mask[0]) begin
    if (switch_open[from_b]) switch_close(from_b, 1, 8'h00, 8'h00);
    switch_last_beat[from_b] = -1;
    return;
  end

  // Flits and idle beats on logical lane 0
  if (beat == 0 && switch_last_beat[from_b] != 0) begin
    switch_flit_start[from_b] = stamp;
    switch_flit_type[from_b] = words[0][7:0];
    switch_flit_seq[from_b] = words[0][15:8];
    if (switch_open[from_b]) switch_close(from_b, 0, words[0][7:0], words[0][15:8]);
  end
  if (beat >= 0) switch_flit_end[from_b] = stamp;
  else if (switch_open[from_b]) switch_now[from_b].idle_after++;
  if (beat < 0 && switch_last_beat[from_b] == 3 && switch_flit_type[from_b][1:0] == 2'd1 &&
      (from_b ? lane_ba.mon.lm_width[switch_flit_seq[from_b]] :
                lane_ab.mon.lm_width[switch_flit_seq[from_b]]) != 0)
    switch_trace_left[from_b] = 16 * 4 + 8;
  switch_last_beat[from_b] = beat;
endfunction

// Queued slots and load flits of this cycle, before the monitors' own cycle counts move on
always @(posedge lclk) begin
  if (switch_watch) begin
    bit taken[2];
    bit last[2];
    longint unsigned stamp;
    taken[0] = die_a.s_axis_tvalid && die_a.s_axis_tready === 1'b1;
    taken[1] = die_b.s_axis_tvalid && die_b.s_axis_tready === 1'b1;
    last[0] = die_a.s_axis_tlast;
    last[1] = die_b.s_axis_tlast;
    for (int d = 0; d < 2; d++) begin
      stamp = d == 0 ? lane_ab.mon.cycle : lane_ba.mon.cycle;
      if (taken[d]) begin
        if (switch_segment_beat[d] == 0) switch_slots_in[d] += 65;
        switch_segment_beat[d] = last[d] ? 0 : (switch_segment_beat[d] + 1) % 16;
      end
      switch_queued[d] = longint'(switch_slots_in[d]) -
          longint'(switch_stream_slots_out(d[0]) - switch_slots_base[d]);
      switch_queued_ring[d][stamp%512] = switch_queued[d];
      if (switch_queued[d] > SWITCH_BACKLOG) switch_backlog_last[d] = lclk_cycle;
      switch_load_ring[d][stamp%1024] = switch_load_flits(d[0]);
    end
  end
end

always @(posedge lclk) begin
  if (switch_watch) begin
    longint unsigned now_ab;
    longint unsigned now_ba;
    now_ab = lane_ab.mon.cycle;
    now_ba = lane_ba.mon.cycle;
    switch_raw[0][now_ab%8] = a_tx_data;
    switch_ack[0][now_ab%8] = a_pwr_ack;
    switch_raw[1][now_ba%8] = b_tx_data;
    switch_ack[1][now_ba%8] = b_pwr_ack;
    while (switch_done[0] + 2 <= now_ab) begin
      switch_cycle(0, switch_done[0]);
      switch_done[0]++;
    end
    while (switch_done[1] + 2 <= now_ba) begin
      switch_cycle(1, switch_done[1]);
      switch_done[1]++;
    end
  end
end

// Every switch of both directions against the Width change rules: only idle beats and at least
// 16 of them at the old width from the width LM flit to the switch SYNC, SYNC on every lane of
// the new width with zero words on the lanes that leave it, joining lanes woken and synced
// before the LM flit, and at least six idle beats at the new width from the SYNC to the next
// flit. Where the load stays under 1.5 times X8, a return to x16 from x8 or x4 must follow a
// queue above BACKLOG at its die. Returns the switches judged to x8 and x4.
function automatic void switch_judge(string test, output int narrow_switches[2]);
  int failures = 0;
  for (int d = 0; d < 2; d++) begin
    narrow_switches[d] = 0;
    for (int k = 0; k < switch_log[d].size(); k++) begin
      switch_record_t entry = switch_log[d][k];
      string direction = d ? "B->A" : "A->B";
      int before_beats = entry.idle_before / (16 / entry.old_width);
      int after_beats = entry.idle_after / (16 / entry.new_width);
      string problem = "";
      $display("RESULT %s switch %s x%0d to x%0d: LM flit %0d at %0d to %0d, SYNC at %0d on %0d lanes (%0d zero), joining lanes synced at %0d, idle before SYNC %0d cycles (%0d beats), idle after SYNC %0d cycles (%0d beats), then %s type %h seq %0d; load %0.1f%% in the window before the LM flit, at most %0d slots queued in the %0d cycles before it%s",
               test, direction, entry.old_width, entry.new_width, entry.lm_seq, entry.lm_start,
               entry.lm_end, entry.sync, entry.sync_lanes, entry.zero_lanes, entry.join_sync,
               entry.idle_before, before_beats, entry.idle_after, after_beats,
               entry.left_data ? "lane 0 left data mode," : "flit", entry.next_type,
               entry.next_seq, entry.load_before, entry.queued_before, SWITCH_BACKLOG_LEAD,
               entry.light_load ? "" : " (no load limit)");
      if (entry.new_width != 16 && entry.new_width != 8 && entry.new_width != 4)
        problem = $sformatf("SYNC on %0d lanes, expected 16, 8 or 4", entry.new_width);
      else if (!entry.after_lm)
        problem = $sformatf("the flit before the SYNC (seq %0d, ended at %0d) carries no width LM",
                            entry.lm_seq, entry.lm_end);
      else if (before_beats < SWITCH_IDLE_BEFORE)
        problem = $sformatf("%0d idle beats at x%0d from the LM flit to the SYNC, expected at least %0d",
                            before_beats, entry.old_width, SWITCH_IDLE_BEFORE);
      else if (entry.new_width < entry.old_width && entry.zero_lanes < entry.old_width - entry.new_width)
        problem = $sformatf("%0d lanes with zero words at the SYNC, %0d leave the width",
                            entry.zero_lanes, entry.old_width - entry.new_width);
      else if (entry.new_width > entry.old_width &&
               (entry.join_sync < 0 || longint'(entry.lm_start) <= entry.join_sync))
        problem = $sformatf("joining lanes first synced at %0d, expected before the LM flit at %0d",
                            entry.join_sync, entry.lm_start);
      else if (!entry.left_data && after_beats < SWITCH_IDLE_AFTER)
        problem = $sformatf("%0d idle beats at x%0d from the SYNC to the next flit (type %h seq %0d), expected at least %0d",
                            after_beats, entry.new_width, entry.next_type, entry.next_seq,
                            SWITCH_IDLE_AFTER);
      else if (entry.new_width == 16 && entry.old_width < 16 && entry.light_load &&
               entry.queued_before <= SWITCH_BACKLOG)
        problem = $sformatf("back to x16 under a light or medium load with at most %0d slots queued in the %0d cycles before the LM flit, BACKLOG is %0d",
                            entry.queued_before, SWITCH_BACKLOG_LEAD, SWITCH_BACKLOG);
      if (entry.new_width != 16 && entry.new_width != entry.old_width) narrow_switches[d]++;
      if (problem != "") begin
        failures++;
        if (failures <= 8)
          tb_error($sformatf("%s seed %0d: %s switch to x%0d with SYNC at cycle %0d: %s", test, seed,
                             direction, entry.new_width, entry.sync, problem));
      end
    end
  end
endfunction

// Whether a direction that ends a phase wider than its target is still on its way down from a
// backlog. The backlog restarts the window, so x16 holds for a whole window after it, and
// towards x4 the first window may stop at x8 and the next one goes on to x4.
function automatic bit switch_still_narrowing(bit from_b, int width, int target,
                                              longint unsigned now, output longint since);
  since = longint'(now) - longint'(switch_backlog_last[from_b]);
  if (switch_backlog_last[from_b] == 0 || width <= target) return 0;
  if (width == 16) return since < SWITCH_NARROW_LAG;
  return target == 4 && since < 2 * SWITCH_NARROW_LAG;
endfunction

// Width steps both ways at once under the width policy, FEC as the plusargs ask: x16 to x8,
// x8 to x4, x4 to x8, x8 to x16, x16 to x4 and x4 to x16. Both dies send the same load, so
// both directions switch within a few hundred cycles of each other. A phase ends at its target
// width, or wider while a backlog at that die (the packet fed at each LM flit on top of a
// waiting one is one) has not yet been followed by the windows that narrow it.
task automatic switch_phase(input string label, input int gap, input int packets, input int target);
  int tx_a;
  int tx_b;
  int widths[2];
  longint unsigned sampled;
  switch_light_load = gap != 0;
  if (gap == 0) begin
    for (int n = 0; n < 6; n++) begin
      die_a.stream_src.stream_send(8'd2, 8'd1, 8'd0, 4096);
      die_b.stream_src.stream_send(8'd3, 8'd1, 8'd0, 4096);
    end
    while (!die_a.stream_src.idle() || !die_b.stream_src.idle()) wait_lclk(16);
  end else begin
    for (int n = 0; n < packets; n++) begin
      die_a.stream_src.stream_send(8'd2, 8'd1, 8'd0, 1024);
      die_b.stream_src.stream_send(8'd3, 8'd1, 8'd0, 1024);
      wait_lclk(gap);
    end
  end
  sampled = lclk_cycle;
  width_sample(label, tx_a, tx_b);
  widths = '{tx_a, tx_b};
  for (int d = 0; d < 2; d++) begin
    string direction = d ? "B->A" : "A->B";
    longint since;
    if (widths[d] == target) continue;
    if (switch_still_narrowing(d[0], widths[d], target, sampled, since))
      $display("RESULT width_switch_idle %s phase: %s at x%0d, %0d cycles after more than %0d slots were queued at die %s",
               label, direction, widths[d], since, SWITCH_BACKLOG, d ? "B" : "A");
    else
      tb_error($sformatf("width_switch_idle seed %0d: %s phase ends %s at x%0d, expected x%0d (last queue above BACKLOG %0d cycles before)",
                         seed, label, direction, widths[d], target, since));
  end
endtask

// A 1 KiB packet queued as each width LM flit leaves, so that data waits at most switches and
// only the rule keeps the idle beats after the SYNC
bit switch_feed = 0;

task automatic switch_feed_start();
  switch_feed = 1;
  fork
    begin
      bit due_ab = 0;
      bit due_ba = 0;
      while (switch_feed) begin
        @(posedge lclk);
        if (lane_ab.mon.switch_due && !due_ab) die_a.stream_src.stream_send(8'd4, 8'd1, 8'd0, 1024);
        if (lane_ba.mon.switch_due && !due_ba) die_b.stream_src.stream_send(8'd5, 8'd1, 8'd0, 1024);
        due_ab = lane_ab.mon.switch_due;
        due_ba = lane_ba.mon.switch_due;
      end
    end
  join_none
endtask

task automatic test_width_switch_idle();
  bit ok;
  int narrow[2];
  reset_both();
  keep_narrow_width();
  die_a.apb.apb_write(CD_WPOL_CFG, 32'(SWITCH_WINDOW));
  die_b.apb.apb_write(CD_WPOL_CFG, 32'(SWITCH_WINDOW));
  die_a.apb.apb_write(CD_WPOL_THR, SWITCH_THRESHOLDS);
  die_b.apb.apb_write(CD_WPOL_THR, SWITCH_THRESHOLDS);
  bring_up(WIDTH_X16 | SPARE_EN | WPOL_EN, ok);
  if (!ok) return;
  switch_watch_start();
  switch_feed_start();
  switch_phase("medium from x16", 90, 44, 8);
  switch_phase("light from x8", 400, 10, 4);
  switch_phase("medium from x4", 90, 44, 8);
  switch_phase("backlog from x8", 0, 0, 16);
  switch_phase("light from x16", 400, 10, 4);
  switch_phase("backlog from x4", 0, 0, 16);
  switch_feed = 0;
  drain(DRAIN_CYCLES, ok);
  wait_lclk(200);
  switch_watch_stop();
  switch_judge("width_switch_idle", narrow);
  if (narrow[0] < 2 || narrow[1] < 2)
    tb_error($sformatf("width_switch_idle seed %0d: %0d and %0d switches to x8 or x4 seen A->B and B->A, expected at least 2 each",
                       seed, narrow[0], narrow[1]));
endtask
