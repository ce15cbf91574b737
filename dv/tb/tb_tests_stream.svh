// Stream and raw flit corner cases at the ports

localparam int STREAM_LONG_BEATS = 1024;
localparam int STREAM_ALL_TIDS = 256;

// Port rules
bit port_checks = 0;
int unsigned port_errors = 0;
bit axis_held[2];
axis_beat_t axis_kept[2];
bit flit_held[2];
logic [512:0] flit_kept[2];
int unsigned whole_src[2];
int unsigned whole_dst[2];

function automatic void port_error(string text);
  port_errors++;
  if (port_errors <= 8) tb_error(text);
endfunction

// A valid that waits for its ready must stay up with its payload unchanged
function automatic void hold_check_axis(input int index, input string port, input logic valid,
                                        input logic ready, input axis_beat_t beat);
  if (axis_held[index] && valid !== 1'b1)
    port_error($sformatf("%s TVALID dropped before its handshake", port));
  else if (axis_held[index] && beat != axis_kept[index])
    port_error($sformatf("%s beat changed while TVALID waited for TREADY", port));
  axis_held[index] = valid === 1'b1 && ready !== 1'b1;
  axis_kept[index] = beat;
endfunction

function automatic void hold_check_flit(input int index, input string port, input logic valid,
                                        input logic ready, input logic [512:0] beat);
  if (flit_held[index] && valid !== 1'b1)
    port_error($sformatf("%s valid dropped before its handshake", port));
  else if (flit_held[index] && beat != flit_kept[index])
    port_error($sformatf("%s beat changed while valid waited for ready", port));
  flit_held[index] = valid === 1'b1 && ready !== 1'b1;
  flit_kept[index] = beat;
endfunction

function automatic void port_checks_start();
  for (int n = 0; n < 2; n++) begin
    axis_held[n] = 0;
    flit_held[n] = 0;
    whole_src[n] = 0;
    whole_dst[n] = 0;
  end
  port_checks = 1;
endfunction

// Index 0 is A to B, so its far ports are on die B
always @(posedge lclk) begin
  if (port_checks) begin
    hold_check_axis(0, "B m_axis", die_b.m_axis_tvalid, die_b.m_axis_tready, die_b.m_beat);
    hold_check_axis(1, "A m_axis", die_a.m_axis_tvalid, die_a.m_axis_tready, die_a.m_beat);
    hold_check_flit(0, "B m_flit", die_b.m_flit_valid, die_b.m_flit_ready,
                    {die_b.m_flit_last, die_b.m_flit_data});
    hold_check_flit(1, "A m_flit", die_a.m_flit_valid, die_a.m_flit_ready,
                    {die_a.m_flit_last, die_a.m_flit_data});

    // m_flit may release only flits whose four beats were all taken at the far s_flit
    if (die_a.s_flit_valid === 1'b1 && die_a.s_flit_ready === 1'b1) whole_src[0]++;
    if (die_b.s_flit_valid === 1'b1 && die_b.s_flit_ready === 1'b1) whole_src[1]++;
    if (die_b.m_flit_valid === 1'b1 && die_b.m_flit_ready === 1'b1) whole_dst[0]++;
    if (die_a.m_flit_valid === 1'b1 && die_a.m_flit_ready === 1'b1) whole_dst[1]++;
    for (int n = 0; n < 2; n++)
      if (whole_dst[n] > 4 * (whole_src[n] / 4))
        port_error($sformatf("%s m_flit beat %0d out before its flit was whole at s_flit (%0d beats in)",
                             n == 0 ? "B" : "A", whole_dst[n], whole_src[n]));
  end
end

// Beats
function automatic logic [63:0] corner_keep(input int pattern);
  logic [63:0] keep;
  case (pattern % 13)
    0: keep = '1;
    1: keep = 64'h1;
    2: keep = 64'h8000_0000_0000_0000;
    3: keep = {16{4'h5}};
    4: keep = {16{4'hA}};
    5: keep = 64'h0000_0000_FFFF_FFFF;
    6: keep = 64'hFFFF_FFFF_0000_0000;
    7: keep = {8{8'h01}};
    8: keep = 64'h8000_0000_0000_0001;
    9: keep = ~(64'h1 << ($urandom % 64));
    10: keep = (64'h1 << (1 + $urandom % 63)) - 64'h1;
    11: keep = ~((64'h1 << (1 + $urandom % 63)) - 64'h1);
    default: begin
      keep = {$urandom, $urandom};
      if (keep == '0) keep[$urandom % 64] = 1'b1;
    end
  endcase
  return keep;
endfunction

function automatic axis_beat_t corner_beat(input logic [7:0] id, input logic [7:0] dest,
                                           input logic [7:0] user, input logic [63:0] keep,
                                           input bit last);
  axis_beat_t beat;
  beat.data = random_beat();
  beat.keep = keep;
  beat.last = last;
  beat.id   = id;
  beat.dest = dest;
  beat.user = user;
  return beat;
endfunction

function automatic void corner_push(input bit from_b, input axis_beat_t beat);
  if (from_b) die_b.stream_src.beat_send(beat);
  else die_a.stream_src.beat_send(beat);
endfunction

// TUSER per beat: 0 constant, 1 new every beat, 2 new from beat 16 on, 3 new every 17 beats
function automatic logic [7:0] corner_user(input int mode, input int beat, input logic [7:0] first);
  case (mode)
    1: return beat % 9 == 8 ? 8'hFF : beat % 9 == 0 ? 8'h00 : 8'h1 << (beat % 9 - 1);
    2: return beat >= 16 ? ~first : first;
    3: return first + 8'(beat / 17);
    default: return first;
  endcase
endfunction

// One packet of `beats` beats. keep_mode 0 is full with a partial last beat, 1 cycles the
// patterns, 2 is full but for one sparse beat at 16 (or the last).
function automatic void corner_packet(input logic [7:0] id, input logic [7:0] dest,
                                      input int beats,
                                      input int user_mode, input int keep_mode,
                                      ref axis_beat_t out[$]);
  logic [7:0] first_user = 8'($urandom);
  int sparse_at = beats > 16 ? 16 : beats - 1;
  out.delete();
  for (int n = 0; n < beats; n++) begin
    logic [63:0] keep = '1;
    if (keep_mode == 1) keep = corner_keep(n + int'(id));
    else if (keep_mode == 2 && n == sparse_at) keep = corner_keep(1 + $urandom % 12);
    else if (keep_mode == 0 && n == beats - 1) keep = corner_keep(10);
    out.push_back(corner_beat(id, dest, corner_user(user_mode, n, first_user), keep,
                              n == beats - 1));
  end
endfunction

// Packets of several TIDs with their beats mixed at random, order per TID kept
function automatic void corner_mix(input bit from_b, input int tids, input int packets,
                                   input int max_beats, input logic [7:0] tid_base);
  axis_beat_t per_tid[int][$];
  int left = 0;
  for (int t = 0; t < tids; t++)
    for (int p = 0; p < packets; p++) begin
      axis_beat_t beats[$];
      corner_packet(tid_base + 8'(t * 29), 8'($urandom), 1 + $urandom % max_beats,
                    $urandom % 4, $urandom % 3, beats);
      foreach (beats[n]) per_tid[t].push_back(beats[n]);
      left += beats.size();
    end
  while (left > 0) begin
    int t = $urandom % tids;
    if (per_tid[t].size() == 0) continue;
    corner_push(from_b, per_tid[t].pop_front());
    left--;
  end
endfunction

function automatic bit streams_idle();
  return die_a.stream_src.idle() && die_b.stream_src.idle() && stream_ab.drained(0) &&
         stream_ba.drained(0);
endfunction

task automatic wait_streams(input string phase, input int max_cycles);
  int waited = 0;
  while (!streams_idle() && waited < max_cycles) begin
    wait_lclk(16);
    waited += 16;
  end
  if (!streams_idle()) tb_error($sformatf("stream phase %s not delivered within %0d cycles", phase,
                                          max_cycles));
  else $display("RESULT stream phase %s done at %0d, beats checked %0d/%0d", phase, lclk_cycle,
                stream_ab.beats_checked, stream_ba.beats_checked);
endtask

// Sinks that stop for long random times
bit sink_stalls_on = 0;
bit sink_stalls_busy = 0;
int unsigned sink_stalls = 0;
int sink_stall_longest = 0;

task automatic sink_stalls_run(input bit stream, input bit raw);
  sink_stalls_busy = 1;
  while (sink_stalls_on) begin
    int stall = 100 + $urandom % 1400;
    int run = 20 + $urandom % 400;
    int which = $urandom % 3;
    if (stream) begin
      die_a.stream_sink.hold = which != 1;
      die_b.stream_sink.hold = which != 0;
    end
    if (raw) begin
      die_a.flit_sink.ready_pct = which != 1 ? 0 : 60;
      die_b.flit_sink.ready_pct = which != 0 ? 0 : 60;
    end
    sink_stalls++;
    if (stall > sink_stall_longest) sink_stall_longest = stall;
    wait_lclk(stall);
    die_a.stream_sink.hold = 0;
    die_b.stream_sink.hold = 0;
    if (raw) begin
      die_a.flit_sink.ready_pct = 60;
      die_b.flit_sink.ready_pct = 60;
    end
    wait_lclk(run);
  end
  sink_stalls_busy = 0;
endtask

// Limits of the stream fields and of the segments
task automatic test_stream_corners();
  bit ok;
  int flush = -1;
  logic [31:0] credit_cfg;
  logic [7:0] tid_limits[5] = '{8'd0, 8'd255, 8'd1, 8'd254, 8'd128};
  logic [7:0] dest_limits[5] = '{8'd255, 8'd0, 8'd254, 8'd1, 8'd127};
  int lengths[15] = '{1, 2, 3, 4, 5, 15, 16, 17, 18, 31, 32, 33, 47, 48, 49};
  longint unsigned start;
  int unsigned checked;
  int tid_order[$];

  void'($value$plusargs("ST_FLUSH=%d", flush));
  reset_both();
  die_a.apb.apb_read(CD_CRD_CFG, credit_cfg);
  if (flush >= 0) begin
    credit_cfg[23:16] = 8'(flush);
    die_a.apb.apb_write(CD_CRD_CFG, credit_cfg);
    die_b.apb.apb_write(CD_CRD_CFG, credit_cfg);
  end
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  port_checks_start();
  $display("RESULT stream_corners st_flush=%0d", credit_cfg[23:16]);

  // Every TKEEP pattern at every segment length, TID and TDEST at their limits
  foreach (lengths[l])
    for (int variant = 0; variant < 3; variant++)
      for (int direction = 0; direction < 2; direction++) begin
        axis_beat_t beats[$];
        int pick = (l + variant) % 5;
        corner_packet(tid_limits[pick], dest_limits[(pick + direction) % 5],
                      lengths[l], variant == 0 ? 0 : variant == 1 ? 1 : 2, variant, beats);
        foreach (beats[n]) corner_push(direction[0], beats[n]);
      end
  wait_streams("keep patterns", 20000);

  // Every TID open at once, one beat of each in turn
  for (int t = 0; t < STREAM_ALL_TIDS; t++) tid_order.push_back(t);
  for (int round = 0; round < 3; round++) begin
    tid_order.shuffle();
    for (int n = 0; n < STREAM_ALL_TIDS; n++) begin
      logic [7:0] id = 8'(tid_order[n]);
      corner_push(0, corner_beat(id, ~id, 8'($urandom), corner_keep($urandom % 13), round == 2));
      corner_push(1, corner_beat(~id, id, 8'($urandom), corner_keep($urandom % 13), round == 2));
    end
  end
  die_a.stream_sink.tready_pct = 50;
  die_b.stream_sink.tready_pct = 50;
  wait_streams("all tids open", 20000);
  die_a.stream_sink.tready_pct = 100;
  die_b.stream_sink.tready_pct = 100;

  // One-beat packets back to back, first on one TID and then on a new TID each
  start = lclk_cycle;
  checked = stream_ab.beats_checked;
  for (int n = 0; n < 512; n++) begin
    logic [7:0] id = n < 256 ? 8'd7 : 8'(n);
    corner_push(0, corner_beat(id, 8'($urandom), 8'($urandom), corner_keep($urandom % 13), 1));
    corner_push(1, corner_beat(id, 8'($urandom), 8'($urandom), corner_keep($urandom % 13), 1));
  end
  wait_streams("one-beat packets", 20000);
  $display("RESULT stream_corners one_beat_packets=%0d cycles=%0d (from queueing to the last delivery, no target)",
           stream_ab.beats_checked - checked, lclk_cycle - start);

  // A 64 KiB packet on TID 255 among 4 KiB packets of other TIDs, behind sinks that stop
  die_a.stream_src.valid_gap_pct = 10;
  die_b.stream_src.valid_gap_pct = 10;
  die_a.stream_sink.tready_pct = 60;
  die_b.stream_sink.tready_pct = 60;
  for (int direction = 0; direction < 2; direction++) begin
    axis_beat_t long_beats[$];
    axis_beat_t short_beats[4][$];
    corner_packet(8'd255, 8'd255, STREAM_LONG_BEATS, 3, 0, long_beats);
    for (int t = 0; t < 4; t++)
      corner_packet(8'(t * 64), 8'(t), 64, t % 4, t % 3, short_beats[t]);
    while (long_beats.size() > 0) begin
      int t = $urandom % 8;
      if (t < 4 && short_beats[t].size() > 0) corner_push(direction[0], short_beats[t].pop_front());
      else corner_push(direction[0], long_beats.pop_front());
    end
    for (int t = 0; t < 4; t++)
      while (short_beats[t].size() > 0) corner_push(direction[0], short_beats[t].pop_front());
  end
  sink_stalls_on = 1;
  fork
    sink_stalls_run(1, 0);
  join_none
  wait_streams("long packet", 60000);

  // Sources with gaps, so segments also close on the flush time
  die_a.stream_src.valid_gap_pct = 50;
  die_b.stream_src.valid_gap_pct = 50;
  corner_mix(0, 8, 4, 40, 8'd3);
  corner_mix(1, 8, 4, 40, 8'd200);
  wait_streams("gapped sources", 60000);
  sink_stalls_on = 0;
  wait (!sink_stalls_busy);

  // Null beats: TKEEP zero inside packets, closing them and making a packet alone
  if ($test$plusargs("NULL_BEATS")) begin
    die_a.stream_src.valid_gap_pct = 0;
    die_b.stream_src.valid_gap_pct = 0;
    for (int direction = 0; direction < 2; direction++) begin
      corner_push(direction[0], corner_beat(8'd9, 8'd1, 8'h11, '1, 0));
      corner_push(direction[0], corner_beat(8'd9, 8'd1, 8'h11, '0, 0));
      corner_push(direction[0], corner_beat(8'd9, 8'd1, 8'h11, 64'hF0, 0));
      corner_push(direction[0], corner_beat(8'd9, 8'd1, 8'h11, '0, 1));
      corner_push(direction[0], corner_beat(8'd10, 8'd2, 8'h22, '0, 1));
      for (int n = 0; n < 20; n++)
        corner_push(direction[0], corner_beat(8'(11 + n % 2), 8'd3, 8'(n / 3),
                                              n % 3 == 0 ? '0 : corner_keep(n), n >= 18));
    end
    wait_streams("null beats", 20000);
  end

  $display("RESULT stream_corners beats=%0d/%0d sink_stalls=%0d longest_stall=%0d port_errors=%0d",
           stream_ab.beats_checked, stream_ba.beats_checked, sink_stalls, sink_stall_longest,
           port_errors);
endtask

// Stream and raw flits together through width changes and a retrain, and each class moving
// while the other's sink is stopped
task automatic test_stream_raw_link();
  bit ok;
  int unsigned changes_ab;
  int unsigned changes_ba;
  int unsigned stream_before;
  int unsigned flits_before[2];
  int waited;
  int pause_at;
  logic [31:0] retrains;
  logic [31:0] status;

  // STANDBY off and a long idle time, so light load narrows the link (reset thresholds)
  reset_both();
  keep_narrow_width();
  die_a.apb.apb_write(CD_WPOL_CFG, 32'd512);
  die_b.apb.apb_write(CD_WPOL_CFG, 32'd512);
  bring_up(WIDTH_X16 | SPARE_EN | WPOL_EN, ok);
  if (!ok) return;
  port_checks_start();
  die_a.flit_sink.ready_pct = 60;
  die_b.flit_sink.ready_pct = 60;
  die_a.stream_sink.tready_pct = 70;
  die_b.stream_sink.tready_pct = 70;
  die_a.flit_src.valid_gap_pct = 20;
  die_b.flit_src.valid_gap_pct = 20;

  for (int round = 0; round < 2; round++) begin
    // Light: a one-beat packet every 48 cycles each way, over 16 TIDs
    for (int n = 0; n < 60; n++) begin
      corner_push(0, corner_beat(8'(n % 16), 8'(n), 8'($urandom), corner_keep($urandom % 13), 1));
      corner_push(1, corner_beat(8'(240 + n % 16), 8'(n), 8'($urandom), corner_keep($urandom % 13), 1));
      wait_lclk(48);
      if (round == 1 && n == 30) begin
        die_a.apb.apb_read(CD_LINK_STS, status);
        $display("RESULT stream_raw_link retrain at width code %0d/%0d", status[5:4], status[7:6]);
        retrain_now(ok);
        if (!ok) return;
      end
    end
    $display("RESULT stream_raw_link round %0d light phase: width changes %0d/%0d", round,
             lane_ab.mon.width_changes, lane_ba.mon.width_changes);

    // Heavy: raw flits with a pause inside a flit, and interleaved packets, both ways
    die_a.flit_src.flit_send(48);
    die_b.flit_src.flit_send(48);
    pause_at = 4 * ((die_a.flit_src.beats_sent + 3) / 4) + 4 * 8 + 2;
    die_a.flit_src.pause_cycles = 1500;
    die_a.flit_src.pause_after_beat = pause_at;
    corner_mix(0, 6, 3, 40, 8'd20);
    corner_mix(1, 6, 3, 40, 8'd120);
    waited = 0;
    while (die_a.flit_src.beats_sent < pause_at && waited < 20000) begin
      wait_lclk(1);
      waited++;
    end

    // Flits taken before the pause must come out while the source waits
    if (die_a.flit_src.beats_sent == pause_at) begin
      wait_lclk(1400);
      $display("RESULT stream_raw_link round %0d raw pause: %0d beats in at A, %0d flits out at B",
               round, pause_at, flit_ab.flits_checked);
      if (whole_dst[0] < 4 * (whole_src[0] / 4))
        tb_error($sformatf("%0d raw flits whole at A's s_flit, only %0d beats out at B after 1,400 cycles",
                           whole_src[0] / 4, whole_dst[0]));
    end else tb_error("raw flit source never reached its pause");
    wait_streams("heavy", 60000);
    drain(DRAIN_CYCLES, ok);
    $display("RESULT stream_raw_link round %0d heavy phase: width changes %0d/%0d", round,
             lane_ab.mon.width_changes, lane_ba.mon.width_changes);
  end

  // Raw sinks stopped: streams must still arrive
  die_a.flit_sink.ready_pct = 0;
  die_b.flit_sink.ready_pct = 0;
  die_a.stream_sink.tready_pct = 100;
  die_b.stream_sink.tready_pct = 100;
  flits_before[0] = flit_ab.flits_checked;
  flits_before[1] = flit_ba.flits_checked;
  die_a.flit_src.flit_send(32);
  die_b.flit_src.flit_send(32);
  wait_lclk(200);
  corner_mix(0, 4, 4, 16, 8'd50);
  corner_mix(1, 4, 4, 16, 8'd150);
  wait_streams("raw sinks stopped", 20000);
  if (flit_ab.flits_checked != flits_before[0] || flit_ba.flits_checked != flits_before[1])
    tb_error("raw flits delivered while both raw sinks held ready low");
  die_a.flit_sink.ready_pct = 100;
  die_b.flit_sink.ready_pct = 100;
  drain(DRAIN_CYCLES, ok);

  // Stream sinks stopped: raw flits must still arrive
  die_a.stream_sink.hold = 1;
  die_b.stream_sink.hold = 1;
  stream_before = stream_ab.beats_checked + stream_ba.beats_checked;
  flits_before[0] = flit_ab.flits_checked;
  flits_before[1] = flit_ba.flits_checked;
  for (int n = 0; n < 8; n++) begin
    die_a.stream_src.stream_send(8'(n % 4), 8'd1, 8'h3C, 4096);
    die_b.stream_src.stream_send(8'(n % 4), 8'd1, 8'hC3, 4096);
  end
  wait_lclk(200);
  die_a.flit_src.flit_send(32);
  die_b.flit_src.flit_send(32);
  waited = 0;
  while ((flit_ab.flits_checked < flits_before[0] + 32 || flit_ba.flits_checked < flits_before[1] + 32)
         && waited < 20000) begin
    wait_lclk(16);
    waited += 16;
  end
  $display("RESULT stream_raw_link raw flits with stream sinks held: %0d/%0d of 32 in %0d cycles",
           flit_ab.flits_checked - flits_before[0], flit_ba.flits_checked - flits_before[1], waited);
  if (flit_ab.flits_checked < flits_before[0] + 32 || flit_ba.flits_checked < flits_before[1] + 32)
    tb_error("raw flits held up behind stopped stream sinks");
  if (stream_ab.beats_checked + stream_ba.beats_checked != stream_before)
    tb_error("stream beats delivered while both stream sinks held TREADY low");
  die_a.stream_sink.hold = 0;
  die_b.stream_sink.hold = 0;

  // Both raw sinks stopping at random while both raw sources burst
  die_a.flit_sink.ready_pct = 60;
  die_b.flit_sink.ready_pct = 60;
  die_a.flit_src.valid_gap_pct = 0;
  die_b.flit_src.valid_gap_pct = 0;
  sink_stalls_on = 1;
  fork
    sink_stalls_run(0, 1);
  join_none
  die_a.flit_src.flit_send(96);
  die_b.flit_src.flit_send(96);
  corner_mix(0, 3, 2, 20, 8'd90);
  corner_mix(1, 3, 2, 20, 8'd190);
  drain(DRAIN_CYCLES, ok);
  sink_stalls_on = 0;
  wait (!sink_stalls_busy);

  changes_ab = lane_ab.mon.width_changes;
  changes_ba = lane_ba.mon.width_changes;
  die_a.apb.apb_read(CD_RETRAINS, retrains);
  $display("RESULT stream_raw_link width_changes=%0d/%0d retrains_a=%0d raw_flits=%0d/%0d beats=%0d/%0d sink_stalls=%0d port_errors=%0d",
           changes_ab, changes_ba, retrains, flit_ab.flits_checked, flit_ba.flits_checked,
           stream_ab.beats_checked, stream_ba.beats_checked, sink_stalls, port_errors);
  if (changes_ab < 2 || changes_ba < 2)
    tb_error("the light phases did not narrow and widen both directions");
endtask
