// Starved-flag answers at the trained width, both directions

localparam int STARVED_ANSWER_X8 = 80;
localparam int STARVED_ANSWER_X4 = 96;
localparam int STARVED_POOL_CAP = 4;
localparam int STARVED_SLOW_CYCLES = 4000;
localparam int STARVED_STALL_CYCLES = 2000;
localparam int STARVED_STALL_BEATS = 20;
localparam int STARVED_PACKETS = 8;
localparam int STARVED_WRITES = 24;
localparam int STARVED_READS = 128;
localparam int STARVED_RAW_FLITS = 32;

function automatic int starved_answer_limit(int width);
  return width == 16 ? STARVED_ANSWER_X16 : width == 8 ? STARVED_ANSWER_X8 : STARVED_ANSWER_X4;
endfunction

// Slow consumers at both dies, so that every class of both directions runs out of credits
int starved_mem_ready[2][3];

task automatic starved_consumers(input bit slow);
  if (slow) begin
    starved_mem_ready[0][0] = die_a.mem.awready_pct;
    starved_mem_ready[0][1] = die_a.mem.wready_pct;
    starved_mem_ready[0][2] = die_a.mem.arready_pct;
    starved_mem_ready[1][0] = die_b.mem.awready_pct;
    starved_mem_ready[1][1] = die_b.mem.wready_pct;
    starved_mem_ready[1][2] = die_b.mem.arready_pct;
    die_a.stream_sink.tready_pct = 15;
    die_b.stream_sink.tready_pct = 15;
    die_a.flit_sink.ready_pct = 10;
    die_b.flit_sink.ready_pct = 10;
    die_a.axi.rready_pct = 20;
    die_b.axi.rready_pct = 20;
    die_a.mem.wready_pct = 10;
    die_b.mem.wready_pct = 10;
    die_a.mem.arready_pct = 10;
    die_b.mem.arready_pct = 10;
  end else begin
    die_a.stream_sink.tready_pct = 100;
    die_b.stream_sink.tready_pct = 100;
    die_a.flit_sink.ready_pct = 100;
    die_b.flit_sink.ready_pct = 100;
    die_a.axi.rready_pct = 100;
    die_b.axi.rready_pct = 100;
    die_a.mem.awready_pct = starved_mem_ready[0][0];
    die_a.mem.wready_pct = starved_mem_ready[0][1];
    die_a.mem.arready_pct = starved_mem_ready[0][2];
    die_b.mem.awready_pct = starved_mem_ready[1][0];
    die_b.mem.wready_pct = starved_mem_ready[1][1];
    die_b.mem.arready_pct = starved_mem_ready[1][2];
  end
endtask

// Every flagged flit of the partner, from its last word at this die's receive pins to the first
// word of the next flit at this die's transmit pins. The run has no replay and no width change,
// so the bound takes no idle beats on top.
function automatic void judge_starved_answers(input bit answer_b, input int width,
                                              output int answers, output longint worst);
  flit_entry_t flagged[$];
  flit_entry_t sent[$];
  longint unsigned log_end = answer_b ? lane_ba.mon.cycle : lane_ab.mon.cycle;
  string die = answer_b ? "B" : "A";
  int bound = starved_answer_limit(width);
  int flit_cycles = 4 * (16 / width);
  int next = 0;
  int late = 0;
  int open = 0;
  int by_class[5] = '{0, 0, 0, 0, 0};
  int polls = 0;
  longint unsigned worst_at = 0;
  answers = 0;
  worst = -1;
  if (answer_b) begin
    flagged = lane_ab.mon.flit_log;
    sent = lane_ba.mon.flit_log;
  end else begin
    flagged = lane_ba.mon.flit_log;
    sent = lane_ab.mon.flit_log;
  end

  foreach (flagged[i]) begin
    longint unsigned arrival;
    longint delay;
    if (flagged[i].type_byte[7:3] == 5'b0) continue;
    arrival = arrival_of(flagged[i]);
    while (next < sent.size() && sent[next].start <= arrival) next++;
    if (next == sent.size()) begin
      if (log_end <= arrival + longint'(bound)) begin
        open++;
        continue;
      end
      delay = longint'(log_end - arrival);
    end else delay = longint'(sent[next].start - arrival);

    answers++;
    for (int c = 0; c < 5; c++) if (flagged[i].type_byte[3+c]) by_class[c]++;
    if (flagged[i].type_byte[1:0] != 2'd1) polls++;
    if (delay > worst) begin
      worst = delay;
      worst_at = arrival;
    end
    if (delay > longint'(bound)) begin
      late++;
      if (late <= 4)
        tb_error($sformatf("starved_answer: flag %b arrived whole at die %s at cycle %0d and was answered %0d cycles later, bound %0d at x%0d",
                           flagged[i].type_byte[7:3], die, arrival, delay, bound, width));
    end
  end

  // Both logs must stay at the trained width
  foreach (sent[i])
    if (sent[i].cycles != flit_cycles) begin
      tb_error($sformatf("starved_answer: die %s sent a flit of %0d cycles at cycle %0d, x%0d takes %0d",
                         die, sent[i].cycles, sent[i].start, width, flit_cycles));
      break;
    end

  $display("RESULT starved_answer die=%s width=x%0d answers=%0d worst=%0d at=%0d bound=%0d late=%0d not_judged=%0d flags_rd=%0d flags_wr=%0d flags_rsp=%0d flags_st=%0d flags_raw=%0d in_control_flits=%0d",
           die, width, answers, worst, worst_at, bound, late, open, by_class[0], by_class[1],
           by_class[2], by_class[3], by_class[4], polls);
endfunction

// Consumer handshakes of every class at each die, stamped with the lane monitors' cycle: AR and
// W at m_axi (RD, WR), R at s_axi (RSP), m_axis (ST) and m_flit (RAW)
longint unsigned starved_port_beats[2][5][$];
bit starved_ports_on = 0;

task automatic starved_watch_ports();
  for (int d = 0; d < 2; d++) for (int c = 0; c < 5; c++) starved_port_beats[d][c].delete();
  starved_ports_on = 1;
  fork
    while (starved_ports_on) begin
      longint unsigned stamp;
      @(posedge lclk);
      stamp = lane_ab.mon.cycle;
      if (die_a.m_axi_arvalid && die_a.m_axi_arready) starved_port_beats[0][0].push_back(stamp);
      if (die_a.m_axi_wvalid && die_a.m_axi_wready) starved_port_beats[0][1].push_back(stamp);
      if (die_a.s_axi_rvalid && die_a.s_axi_rready) starved_port_beats[0][2].push_back(stamp);
      if (die_a.m_axis_tvalid && die_a.m_axis_tready) starved_port_beats[0][3].push_back(stamp);
      if (die_a.m_flit_valid && die_a.m_flit_ready) starved_port_beats[0][4].push_back(stamp);
      if (die_b.m_axi_arvalid && die_b.m_axi_arready) starved_port_beats[1][0].push_back(stamp);
      if (die_b.m_axi_wvalid && die_b.m_axi_wready) starved_port_beats[1][1].push_back(stamp);
      if (die_b.s_axi_rvalid && die_b.s_axi_rready) starved_port_beats[1][2].push_back(stamp);
      if (die_b.m_axis_tvalid && die_b.m_axis_tready) starved_port_beats[1][3].push_back(stamp);
      if (die_b.m_flit_valid && die_b.m_flit_ready) starved_port_beats[1][4].push_back(stamp);
    end
  join_none
endtask

// Slots of a class's stream up to the end of each consumer handshake, from the message headers
// decoded on the partner's lanes. Header and side slots come first, then four data slots a beat.
// An AR is one slot, read at the latest when it is issued at m_axi.
function automatic void starved_beat_positions(input logic [127:0] headers[$],
                                               output longint unsigned positions[$]);
  longint unsigned slots = 0;
  positions.delete();
  foreach (headers[i]) begin
    logic [127:0] header = headers[i];
    int beats = 1;
    int lead = 1;
    int beat_slots = 4;
    bit side = 0;
    case (header[7:0])
      8'h01: beat_slots = 0;
      8'h02: begin
        beats = int'(header[104:101]) + 1;
        side = header[105];
      end
      8'h03: begin
        beats = int'(header[11:8]) + 1;
        side = header[12];
      end
      8'h04: begin
        beats = 0;
        for (int g = 0; g <= int'(header[9:8]); g++) beats += int'(header[10+24*g+18+:4]) + 1;
      end
      8'h06: begin
        beats = int'(header[35:32]) + 1;
        side = header[36];
      end
      default: beats = 4;
    endcase
    if (side) lead += (beats + 1) / 2;
    for (int b = 0; b < beats; b++)
      positions.push_back(slots + longint'(lead + beat_slots * (b + 1)));
    slots += longint'(lead + beat_slots * beats);
  end
endfunction

// The credits in the answer to a starved flag. The receiver reads each class's rows in order
// and grants a row again once its last slot has been read, so every beat handed over at the
// answering die's ports by the time the flagged flit arrived whole has freed its rows, and the
// answer must carry them on top of the dedicated rows. A flit that starts just after the arrival
// may have been built before the flag was taken, so the answer can be any flit within the bound.
// The counters never go back, so we judge the last flit that starts within the bound, or the
// first one after it when none does (the timing judge fails that flag already).
function automatic void judge_starved_credits(input bit answer_b, input int width,
                                              input logic [7:0] base[5], input int dedicated[5],
                                              output int judged, output int short_answers,
                                              output longint margin);
  flit_entry_t flagged[$];
  flit_entry_t sent[$];
  longint unsigned positions[5][$];
  longint grants[$];
  longint grant[5];
  int beat_next[5] = '{0, 0, 0, 0, 0};
  string die = answer_b ? "B" : "A";
  string partner = answer_b ? "A" : "B";
  longint unsigned log_end = answer_b ? lane_ba.mon.cycle : lane_ab.mon.cycle;
  int bound = starved_answer_limit(width);
  int next = 0;
  int open = 0;
  if (answer_b) begin
    flagged = lane_ab.mon.flit_log;
    sent = lane_ba.mon.flit_log;
    for (int c = 0; c < 5; c++) starved_beat_positions(lane_ab.mon.class_headers[c], positions[c]);
  end else begin
    flagged = lane_ba.mon.flit_log;
    sent = lane_ab.mon.flit_log;
    for (int c = 0; c < 5; c++) starved_beat_positions(lane_ba.mon.class_headers[c], positions[c]);
  end
  judged = 0;
  short_answers = 0;
  margin = 1 << 30;

  // Cumulative counters of every flit the answering die sent, unwrapped from their 8 bits
  for (int c = 0; c < 5; c++) grant[c] = longint'(base[c]);
  foreach (sent[k]) begin
    for (int c = 0; c < 5; c++) begin
      logic [7:0] step = sent[k].credits[8*c+:8] - 8'(grant[c]);
      if (step >= 8'd128)
        tb_error($sformatf("starved_answer seed %0d: die %s's %s credit counter went back from %0d to %0d in its flit at cycle %0d",
                           seed, die, CLASS_NAMES[c], 8'(grant[c]), sent[k].credits[8*c+:8],
                           sent[k].start));
      grant[c] += longint'(step);
      grants.push_back(grant[c]);
    end
  end
  for (int c = 0; c < 5; c++)
    if (starved_port_beats[answer_b][c].size() > positions[c].size())
      tb_error($sformatf("starved_answer seed %0d: %0d %s beats at die %s's ports, %0d decoded on the lanes",
                         seed, starved_port_beats[answer_b][c].size(), CLASS_NAMES[c], die,
                         positions[c].size()));

  foreach (flagged[i]) begin
    longint unsigned arrival;
    int answer;
    if (flagged[i].type_byte[7:3] == 5'b0) continue;
    arrival = arrival_of(flagged[i]);
    if (log_end <= arrival + longint'(bound)) begin
      open++;
      continue;
    end
    while (next < sent.size() && sent[next].start <= arrival) next++;
    if (next == sent.size()) break;
    answer = next;
    while (answer + 1 < sent.size() && sent[answer + 1].start <= arrival + longint'(bound))
      answer++;

    for (int c = 0; c < 5; c++) begin
      longint freed;
      longint required;
      longint seen;
      while (beat_next[c] < starved_port_beats[answer_b][c].size() &&
             starved_port_beats[answer_b][c][beat_next[c]] <= arrival)
        beat_next[c]++;
      if (!flagged[i].type_byte[3+c]) continue;
      freed = beat_next[c] == 0 || beat_next[c] > positions[c].size() ? 0 :
          longint'(positions[c][beat_next[c] - 1] / 4);
      required = longint'(dedicated[c]) + freed;
      seen = grants[5*answer+c];
      judged++;
      if (seen - required < margin) margin = seen - required;
      if (seen < required) begin
        short_answers++;
        if (short_answers <= 4)
          tb_error($sformatf("starved_answer seed %0d: %s flag of the flit from die %s that arrived whole at cycle %0d, answered by die %s with %s credits %0d (counter %0d) in its last flit within the bound, started at cycle %0d, expected at least %0d (counter %0d): %0d dedicated rows plus %0d freed by %0d beats at its ports",
                             seed, CLASS_NAMES[c], partner, arrival, die, CLASS_NAMES[c], seen,
                             8'(seen), sent[answer].start, required, 8'(required), dedicated[c],
                             freed, beat_next[c]));
      end
    end
  end
  $display("RESULT starved_answer credits die=%s judged=%0d short=%0d least_margin_rows=%0d not_judged=%0d releases_from_%s=%0d beats_rd=%0d beats_wr=%0d beats_rsp=%0d beats_st=%0d beats_raw=%0d",
           die, judged, short_answers, margin, open, partner,
           answer_b ? lane_ab.mon.release_cycle.size() : lane_ba.mon.release_cycle.size(),
           starved_port_beats[answer_b][0].size(), starved_port_beats[answer_b][1].size(),
           starved_port_beats[answer_b][2].size(), starved_port_beats[answer_b][3].size(),
           starved_port_beats[answer_b][4].size());
endfunction

task automatic test_starved_answer();
  bit ok;
  int width = 16;
  int pool_cap = STARVED_POOL_CAP;
  logic [31:0] power;
  logic [31:0] alloc;
  logic [31:0] credit_cfg;
  int unsigned trainings_ab;
  int unsigned trainings_ba;
  int unsigned changes_ab;
  int unsigned changes_ba;
  int unsigned beats_ab = stream_ab.beats_checked;
  int unsigned beats_ba = stream_ba.beats_checked;
  int unsigned raw_ab = flit_ab.flits_checked;
  int unsigned raw_ba = flit_ba.flits_checked;
  int unsigned writes_ab = axi_ab.writes_checked;
  int unsigned writes_ba = axi_ba.writes_checked;
  int unsigned reads_ab = axi_ab.reads_data_checked;
  int unsigned reads_ba = axi_ba.reads_data_checked;
  int stall_base[2];
  int answers[2];
  longint worst[2];
  logic [7:0] credit_base[2][5];
  int dedicated[2][5];
  int judged[2];
  int short_answers[2];
  longint margin[2];

  void'($value$plusargs("WIDTH=%d", width));
  void'($value$plusargs("POOL_CAP=%d", pool_cap));
  if (width != 16 && width != 8 && width != 4) begin
    tb_error($sformatf("WIDTH=%0d, expected 16, 8 or 4", width));
    return;
  end
  reset_both();

  // STANDBY off, a small pool, and stream segments held open through a source stall
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[2] = 1'b0;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
  die_a.apb.apb_read(CD_CRD_ALLOC1, alloc);
  alloc[15:8] = 8'(pool_cap);
  die_a.apb.apb_write(CD_CRD_ALLOC1, alloc);
  die_b.apb.apb_write(CD_CRD_ALLOC1, alloc);
  die_a.apb.apb_read(CD_CRD_CFG, credit_cfg);
  credit_cfg[23:16] = 8'd255;
  die_a.apb.apb_write(CD_CRD_CFG, credit_cfg);
  die_b.apb.apb_write(CD_CRD_CFG, credit_cfg);
  bring_up((width == 8 ? WIDTH_X8 : width == 4 ? WIDTH_X4 : WIDTH_X16) | SPARE_EN, ok);
  if (!ok) return;
  wait_lclk(200);
  if (lane_ab.mon.link_width != width || lane_ba.mon.link_width != width) begin
    tb_error($sformatf("trained at x%0d and x%0d, expected x%0d", lane_ab.mon.link_width,
                       lane_ba.mon.link_width, width));
    return;
  end

  // Logs, counters and slot streams start together, with no message sent since the link
  // layer was initialised
  flit_logs_on();
  for (int c = 0; c < 5; c++) begin
    credit_base[0][c] = lane_ab.mon.credit[c];
    credit_base[1][c] = lane_ba.mon.credit[c];
    lane_ab.mon.class_headers[c].delete();
    lane_ba.mon.class_headers[c].delete();
    if (lane_ab.mon.slots_sent[c] != 0 || lane_ba.mon.slots_sent[c] != 0)
      tb_error($sformatf("%s slots sent before the logs start, %0d from A and %0d from B",
                         CLASS_NAMES[c], lane_ab.mon.slots_sent[c], lane_ba.mon.slots_sent[c]));
  end
  for (int d = 0; d < 2; d++) begin
    logic [31:0] rows[2];
    if (d == 0) begin
      die_a.apb.apb_read(CD_CRD_ALLOC0, rows[0]);
      die_a.apb.apb_read(CD_CRD_ALLOC1, rows[1]);
    end else begin
      die_b.apb.apb_read(CD_CRD_ALLOC0, rows[0]);
      die_b.apb.apb_read(CD_CRD_ALLOC1, rows[1]);
    end
    for (int c = 0; c < 4; c++) dedicated[d][c] = int'(rows[0][8*c+:8]);
    dedicated[d][4] = int'(rows[1][7:0]);
  end
  starved_watch_ports();
  trainings_ab = lane_ab.mon.trainings;
  trainings_ba = lane_ba.mon.trainings;
  changes_ab = lane_ab.mon.width_changes;
  changes_ba = lane_ba.mon.width_changes;

  // Every class busy both ways behind slow consumers
  starved_consumers(1);
  for (int n = 0; n < STARVED_PACKETS; n++) begin
    die_a.stream_src.stream_send(8'(n % 4), 8'd2, 8'h11, 4096);
    die_b.stream_src.stream_send(8'(n % 4), 8'd3, 8'h22, 4096);
  end
  die_a.flit_src.flit_send(STARVED_RAW_FLITS);
  die_b.flit_src.flit_send(STARVED_RAW_FLITS);
  for (int n = 0; n < STARVED_WRITES; n++) begin
    die_a.axi.axi_write(8'(n % 8), REGION_STREAM + 48'(n * 256), 3, 6, BURST_INCR);
    die_b.axi.axi_write(8'(n % 8), REGION_STREAM + 48'(n * 256), 3, 6, BURST_INCR);
  end
  for (int n = 0; n < STARVED_READS; n++) begin
    die_a.axi.axi_read(8'(n % 16), REGION_RANDOM + 48'(n * 64), 0, 6, BURST_INCR);
    die_b.axi.axi_read(8'(n % 16), REGION_RANDOM + 48'(n * 64), 0, 6, BURST_INCR);
  end
  wait_lclk(STARVED_SLOW_CYCLES);
  starved_consumers(0);
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  wait_lclk(200);

  // Each stream stops inside a packet while the raw flits of both dies starve. The answering
  // die then has a message under way and must not hold its answer past the bound.
  stall_base[0] = int'(die_a.stream_src.beats_sent);
  stall_base[1] = int'(die_b.stream_src.beats_sent);
  die_a.stream_src.pause_after_beat = stall_base[0] + STARVED_STALL_BEATS;
  die_b.stream_src.pause_after_beat = stall_base[1] + STARVED_STALL_BEATS;
  die_a.stream_src.pause_cycles = STARVED_STALL_CYCLES;
  die_b.stream_src.pause_cycles = STARVED_STALL_CYCLES;
  die_a.flit_sink.ready_pct = 5;
  die_b.flit_sink.ready_pct = 5;
  die_a.stream_src.stream_send(8'd6, 8'd7, 8'd8, 4096);
  die_b.stream_src.stream_send(8'd6, 8'd7, 8'd8, 4096);
  die_a.flit_src.flit_send(STARVED_RAW_FLITS);
  die_b.flit_src.flit_send(STARVED_RAW_FLITS);
  wait_lclk(STARVED_STALL_CYCLES);
  die_a.flit_sink.ready_pct = 100;
  die_b.flit_sink.ready_pct = 100;
  drain(DRAIN_CYCLES, ok);
  die_a.stream_src.pause_after_beat = -1;
  die_b.stream_src.pause_after_beat = -1;
  if (!ok) return;
  wait_lclk(200);

  // Answers at both dies, their timing and their credits
  starved_ports_on = 0;
  judge_starved_answers(0, width, answers[0], worst[0]);
  judge_starved_answers(1, width, answers[1], worst[1]);
  if (answers[0] == 0) tb_error("case not reached: die A answered no starved flag");
  if (answers[1] == 0) tb_error("case not reached: die B answered no starved flag");
  judge_starved_credits(0, width, credit_base[0], dedicated[0], judged[0], short_answers[0],
                        margin[0]);
  judge_starved_credits(1, width, credit_base[1], dedicated[1], judged[1], short_answers[1],
                        margin[1]);
  if (judged[0] == 0 || judged[1] == 0)
    tb_error($sformatf("case not reached: %0d and %0d flagged classes judged for credits at A and B",
                       judged[0], judged[1]));

  // No replay, retrain or width change, and everything delivered
  if (lane_ab.mon.replays != 0 || lane_ba.mon.replays != 0 ||
      lane_ab.mon.trainings != trainings_ab || lane_ba.mon.trainings != trainings_ba ||
      lane_ab.mon.width_changes != changes_ab || lane_ba.mon.width_changes != changes_ba)
    tb_error("the lane monitors saw a replay, a training or a width change after bring-up");
  if (stream_ab.beats_checked - beats_ab != (STARVED_PACKETS + 1) * 64 ||
      stream_ba.beats_checked - beats_ba != (STARVED_PACKETS + 1) * 64)
    tb_error($sformatf("stream beats checked %0d and %0d, %0d sent each way",
                       stream_ab.beats_checked - beats_ab, stream_ba.beats_checked - beats_ba,
                       (STARVED_PACKETS + 1) * 64));
  if (flit_ab.flits_checked - raw_ab != 2 * STARVED_RAW_FLITS ||
      flit_ba.flits_checked - raw_ba != 2 * STARVED_RAW_FLITS)
    tb_error($sformatf("raw flits checked %0d and %0d, %0d sent each way",
                       flit_ab.flits_checked - raw_ab, flit_ba.flits_checked - raw_ba,
                       2 * STARVED_RAW_FLITS));
  if (axi_ab.writes_checked - writes_ab != STARVED_WRITES ||
      axi_ba.writes_checked - writes_ba != STARVED_WRITES)
    tb_error($sformatf("writes checked %0d and %0d, %0d sent each way",
                       axi_ab.writes_checked - writes_ab, axi_ba.writes_checked - writes_ba,
                       STARVED_WRITES));
  if (axi_ab.reads_data_checked - reads_ab != STARVED_READS ||
      axi_ba.reads_data_checked - reads_ba != STARVED_READS)
    tb_error($sformatf("reads checked %0d and %0d, %0d sent each way",
                       axi_ab.reads_data_checked - reads_ab, axi_ba.reads_data_checked - reads_ba,
                       STARVED_READS));
  lane_ab.mon.keep_log = 0;
  lane_ba.mon.keep_log = 0;
endtask
