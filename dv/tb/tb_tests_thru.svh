// Throughput figures from the ports and lanes, and the credit release under a stream

localparam int RAW_FLITS = 1024;
localparam int RAW_SKIP_BEATS = 512;
localparam real RAW_TARGET_PCT = 85.0;
localparam int RECLAIM_PACKETS = 64;
localparam int RECLAIM_WRITES = 96;
localparam int ST_CLASS = 3;
localparam int ST_DEDICATED_ROWS = 19;
// Largest WR and ST messages are 73 slots, and a weight of 4 lets WR send four in a row. With
// the ST message, a B and an LM slot that is 367 slots, 25 flits at x16 (27 with FEC on, which
// carries 14 slots a flit), plus one credit loop of 64 cycles.
localparam int ST_GAP_SLOTS = 367;

function automatic int st_gap_bound();
  return 4 * ((ST_GAP_SLOTS + flit_slots() - 1) / flit_slots()) + CREDIT_LOOP_TARGET;
endfunction

// Flit logs of the two directions
function automatic void flit_logs_on();
  lane_ab.mon.flit_log.delete();
  lane_ba.mon.flit_log.delete();
  lane_ab.mon.keep_log = 1;
  lane_ba.mon.keep_log = 1;
endfunction

function automatic longint unsigned arrival_of(flit_entry_t entry);
  return entry.start + longint'(entry.cycles - 1 + lane_delay);
endfunction

// Every flit with a starved flag must be followed at the partner's pins by a flit of the
// partner, which carries credits in its header. The answer starts at most 64 cycles after the
// flagged flit has arrived whole at x16, 80 at x8 and 96 at x4, plus the idle beats in front of
// a replay or after a width LM. A flag that arrives near the end of the log is not judged.
function automatic int starved_answer_bound(flit_entry_t answer, flit_entry_t previous);
  int beat = answer.cycles / 4;
  int bound = beat == 1 ? STARVED_ANSWER_X16 : beat == 2 ? STARVED_ANSWER_X16 + 16 : STARVED_ANSWER_X16 + 32;
  if (answer.type_byte[1:0] == 2'd1 && !answer.fresh) bound += 6 * beat;
  if (previous.width_lm) bound += 16 * (previous.cycles / 4);
  return bound;
endfunction

function automatic void check_starved_answers(string test, bit from_b, longint unsigned after);
  flit_entry_t flagged[$];
  flit_entry_t answers[$];
  string direction = from_b ? "B" : "A";
  int flags = 0;
  int late = 0;
  int next = 0;
  longint worst = -1;
  longint unsigned worst_at = 0;
  longint unsigned last_cycle = lane_ab.mon.cycle;
  if (from_b) begin
    flagged = lane_ba.mon.flit_log;
    answers = lane_ab.mon.flit_log;
  end else begin
    flagged = lane_ab.mon.flit_log;
    answers = lane_ba.mon.flit_log;
  end
  foreach (flagged[i]) begin
    longint unsigned arrival = arrival_of(flagged[i]);
    longint delay;
    int bound = STARVED_ANSWER_X16 + 32 + 16 * 4;
    if (flagged[i].start < after || flagged[i].type_byte[7:3] == 5'b0) continue;
    while (next < answers.size() && answers[next].start <= arrival) next++;
    if (next == answers.size()) begin
      if (last_cycle <= arrival + longint'(bound)) continue;
      delay = longint'(last_cycle - arrival);
    end else begin
      delay = longint'(answers[next].start - arrival);
      bound = starved_answer_bound(answers[next], answers[next > 0 ? next - 1 : 0]);
    end
    flags++;
    if (delay > worst) begin
      worst = delay;
      worst_at = arrival;
    end
    if (delay > bound) begin
      late++;
      if (late <= 4)
        tb_error($sformatf("%s: starved flag %b from %s arrived whole at cycle %0d and was answered %0d cycles later, bound %0d",
                           test, flagged[i].type_byte[7:3], direction, arrival, delay, bound));
    end
  end
  $display("RESULT %s starved_flags_from_%s=%0d answer_max=%0d at=%0d bound_x16=%0d late=%0d", test,
           direction, flags, worst, worst_at, STARVED_ANSWER_X16, late);
endfunction

function automatic string cause_name(int cause);
  case (cause)
    0: return "starved_answer";
    1: return "nak_answer";
    2: return "held_update";
    3: return "coalesced_ack";
    4: return "poll";
    5: return "nak";
    6: return "credit_update";
    7: return "idle_ack";
    default: return "other";
  endcase
endfunction

// Control flits from B to A from index `first` of its log up to `logged`, by the first cause
// that fits. Flits from A count for B once they have arrived whole, and what B's flit reports is
// compared with its previous header. A starved sender sets its flag in every header, so a flit
// counts as a poll only when its ACK and credits are unchanged.
function automatic void control_causes(input int first, input int logged, input int coalesce,
                                       output int counts[CAUSES]);
  flit_entry_t sent[$] = lane_ba.mon.flit_log;
  flit_entry_t received[$] = lane_ab.mon.flit_log;
  int next = 0;
  for (int c = 0; c < CAUSES; c++) counts[c] = 0;
  for (int i = first; i < logged && i < sent.size(); i++) begin
    flit_entry_t flit = sent[i];
    flit_entry_t previous = sent[i > 0 ? i - 1 : 0];
    bit nak_in = 0;
    bit starved_in = 0;
    bit data_in = 0;
    longint unsigned first_data = 0;
    int cause;
    if (flit.type_byte[1:0] == 2'd1) continue;
    while (next < received.size() && arrival_of(received[next]) < previous.start) next++;
    for (int r = next; r < received.size() && arrival_of(received[r]) < flit.start; r++) begin
      if (received[r].type_byte[1:0] == 2'd3) nak_in = 1;
      if (received[r].type_byte[7:3] != 5'b0) starved_in = 1;
      if (received[r].type_byte[1:0] == 2'd1 && !data_in) begin
        data_in = 1;
        first_data = arrival_of(received[r]);
      end
    end
    if (flit.type_byte[1:0] == 2'd3) cause = 5;
    else if (nak_in) cause = 1;
    else if (starved_in) cause = 0;
    else if (i > 0 && flit.credits != previous.credits) cause = flit.mid_message ? 2 : 6;
    else if (i > 0 && flit.ack != previous.ack)
      cause = data_in && flit.start - first_data >= longint'(coalesce) ? 3 : 7;
    else if (flit.type_byte[7:3] != 5'b0) cause = 4;
    else cause = 8;
    counts[cause]++;
  end
endfunction

// Reads of the B to A direction, decoded at B's lanes, and AR to first R beat at A's s_axi
typedef struct {
  int unsigned r_messages;
  int unsigned r_reads;
  int unsigned data_flits;
  longint unsigned slots;
  int unsigned control_flits;
} read_lanes_t;

read_lanes_t read_lanes[2];

// Gaps between B's data flits while the reads are measured. Each monitor cycle keeps the reads
// whose R has left B's m_axi but not yet B's lanes, the reads still at the far memory, and B's
// RSP starved flag in its last flit.
bit gap_probe_on = 0;
int gap_log_first = 0;
int gap_log_last = 0;
int unsigned gap_reads_base = 0;
longint unsigned gap_ar_taken = 0;
longint unsigned gap_r_taken = 0;
longint unsigned gap_r_cycle[$];
int unsigned gap_r_sent = 0;
int gap_held[longint unsigned];
int gap_at_memory[longint unsigned];
bit gap_rsp_starved[longint unsigned];

always @(posedge lclk)
  if (gap_probe_on) begin
    if (die_b.m_axi_arvalid === 1'b1 && die_b.m_axi_arready === 1'b1) gap_ar_taken++;
    if (die_b.m_axi_rvalid === 1'b1 && die_b.m_axi_rready === 1'b1 && die_b.m_axi_rlast === 1'b1)
    begin
      gap_r_taken++;
      gap_r_cycle.push_back(lclk_cycle);
    end
    while (gap_r_sent < lane_ba.mon.r_reads - gap_reads_base && gap_r_cycle.size() > 0) begin
      void'(gap_r_cycle.pop_front());
      gap_r_sent++;
    end
    gap_held[lane_ba.mon.cycle] = gap_r_cycle.size();
    gap_at_memory[lane_ba.mon.cycle] = int'(gap_ar_taken - gap_r_taken);
    gap_rsp_starved[lane_ba.mon.cycle] = lane_ba.mon.starved[2];
  end

function automatic void read_lanes_mark(input int index);
  read_lanes[index].r_messages = lane_ba.mon.r_messages;
  read_lanes[index].r_reads = lane_ba.mon.r_reads;
  read_lanes[index].data_flits = lane_ba.mon.new_data_flits;
  read_lanes[index].slots = lane_ba.mon.slots_used;
  read_lanes[index].control_flits = lane_ba.mon.control_flits;
  if (index == 0) begin
    gap_log_first = lane_ba.mon.flit_log.size();
    gap_reads_base = lane_ba.mon.r_reads;
    gap_ar_taken = 0;
    gap_r_taken = 0;
    gap_r_cycle.delete();
    gap_r_sent = 0;
    gap_held.delete();
    gap_at_memory.delete();
    gap_rsp_starved.delete();
    gap_probe_on = 1;
  end else begin
    gap_log_last = lane_ba.mon.flit_log.size();
    gap_probe_on = 0;
  end
endfunction

// Every cycle of a gap between two data flits of B goes to the first cause that fits: R data
// waited at B while B's last flit flagged RSP starved (rsp_credits), R data waited at B without
// that flag (r_in_b), reads were at the far memory and none had returned (far_memory), or no read
// was at B (no_read). Only printed, the row is not judged on it.
function automatic void print_read_gaps();
  flit_entry_t sent[$] = lane_ba.mon.flit_log;
  string names[4] = '{"rsp_credits", "r_in_b", "far_memory", "no_read"};
  int total[4] = '{0, 0, 0, 0};
  int previous = -1;
  int gaps = 0;
  int controls = 0;
  longint unsigned last_gap_end = 0;
  longint unsigned first_data = 0;
  longint unsigned last_data = 0;
  for (int i = gap_log_first; i < gap_log_last && i < sent.size(); i++) begin
    longint unsigned from;
    longint unsigned till;
    int split[4] = '{0, 0, 0, 0};
    int held = 0;
    if (sent[i].type_byte[1:0] != 2'd1) continue;
    last_data = sent[i].start + longint'(sent[i].cycles);
    if (previous < 0) begin
      first_data = sent[i].start;
      previous = i;
      continue;
    end
    from = sent[previous].start + longint'(sent[previous].cycles);
    till = sent[i].start;
    if (till <= from) begin
      previous = i;
      continue;
    end

    for (longint unsigned c = from; c < till; c++) begin
      int r_at_b = gap_held.exists(c) ? gap_held[c] : 0;
      int at_memory = gap_at_memory.exists(c) ? gap_at_memory[c] : 0;
      bit flagged = gap_rsp_starved.exists(c) ? gap_rsp_starved[c] : 1'b0;
      split[r_at_b > 0 ? (flagged ? 0 : 1) : at_memory > 0 ? 2 : 3]++;
      if (r_at_b > held) held = r_at_b;
    end
    for (int k = 0; k < 4; k++) total[k] += split[k];
    gaps++;
    controls += i - previous - 1;
    last_gap_end = till;
    $display("RESULT rd_throughput gap %0d at=%0d cycles=%0d control_flits=%0d r_in_b_max=%0d rsp_credits=%0d r_in_b=%0d far_memory=%0d no_read=%0d",
             gaps, from, till - from, i - previous - 1, held, split[0], split[1], split[2],
             split[3]);
    previous = i;
  end
  $display("RESULT rd_throughput b_gaps=%0d control_flits=%0d data_flits_from=%0d to=%0d last_gap_end=%0d cycles %s=%0d %s=%0d %s=%0d %s=%0d",
           gaps, controls, first_data, last_data, last_gap_end, names[0], total[0], names[1],
           total[1], names[2], total[2], names[3], total[3]);
endfunction

// Single-beat reads return in order per ID, so the AR cycles of each ID form a queue. The first
// and last 128 reads are left out, because the link is filling or draining then.
task automatic loaded_round_trip(input int reads, output real mean, output longint worst,
                                 output int counted, output real outstanding_mean);
  longint unsigned ar_cycle[256][$];
  int ar_index[256][$];
  int issued = 0;
  int returned = 0;
  int waited = 0;
  longint sum = 0;
  longint outstanding_sum = 0;
  longint measured_cycles = 0;
  mean = 0.0;
  worst = 0;
  counted = 0;
  outstanding_mean = 0.0;
  while (returned < reads && waited < DRAIN_CYCLES) begin
    @(posedge lclk);
    waited++;

    // Reads outstanding at s_axi, from the first R beat to the last
    if (returned > 0 || die_a.s_axi_rvalid === 1'b1 && die_a.s_axi_rready === 1'b1) begin
      outstanding_sum += longint'(issued - returned);
      measured_cycles++;
    end
    if (die_a.s_axi_arvalid === 1'b1 && die_a.s_axi_arready === 1'b1) begin
      ar_cycle[die_a.s_axi_arid].push_back(lclk_cycle);
      ar_index[die_a.s_axi_arid].push_back(issued);
      issued++;
    end
    if (die_a.s_axi_rvalid === 1'b1 && die_a.s_axi_rready === 1'b1 && die_a.s_axi_rlast === 1'b1)
    begin
      if (ar_cycle[die_a.s_axi_rid].size() == 0) begin
        tb_error($sformatf("R for ID %0d with no AR outstanding", die_a.s_axi_rid));
        return;
      end
      begin
        longint start = longint'(ar_cycle[die_a.s_axi_rid].pop_front());
        int index = ar_index[die_a.s_axi_rid].pop_front();
        longint latency = longint'(lclk_cycle) - start;
        if (index >= 128 && index < reads - 128) begin
          sum += latency;
          counted++;
          if (latency > worst) worst = latency;
        end
      end
      returned++;
    end
  end
  if (counted > 0) mean = real'(sum) / real'(counted);
  if (measured_cycles > 0) outstanding_mean = real'(outstanding_sum) / real'(measured_cycles);
endtask

task automatic print_read_lanes(input real rt_mean, input longint rt_max, input int rt_reads);
  read_lanes_t start = read_lanes[0];
  read_lanes_t finish = read_lanes[1];
  real reads_per_message;
  real slots_per_flit;
  int unsigned messages = finish.r_messages - start.r_messages;
  int unsigned flits = finish.data_flits - start.data_flits;
  reads_per_message = messages > 0 ? real'(finish.r_reads - start.r_reads) / real'(messages) : 0.0;
  slots_per_flit = flits > 0 ? real'(finish.slots - start.slots) / real'(flits) : 0.0;
  $display("RESULT rd_throughput direction=B->A reads_per_r_message=%0.2f r_messages=%0d slots_per_data_flit=%0.2f data_flits=%0d control_flits=%0d",
           reads_per_message, messages, slots_per_flit, flits,
           finish.control_flits - start.control_flits);
  $display("RESULT rd_throughput loaded_round_trip_mean=%0.1f loaded_round_trip_max=%0d reads=%0d",
           rt_mean, rt_max, rt_reads);
  if (messages == 0 || flits == 0) tb_error("no R message decoded on the B to A lanes");
  if (finish.r_reads - start.r_reads < 2048)
    tb_error($sformatf("%0d reads decoded on the B to A lanes, 2048 were returned",
                       finish.r_reads - start.r_reads));
  if (rt_reads == 0) tb_error("no loaded read round trip measured");
  print_read_gaps();
endtask

// Raw flits both ways at once
task automatic raw_rate(input bit at_b, input int beats, output real pct);
  longint unsigned first = 0;
  longint unsigned last = 0;
  int seen = 0;
  int waited = 0;
  while (seen < beats && waited < 40 * beats) begin
    @(posedge lclk);
    waited++;
    if (at_b ? (die_b.m_flit_valid === 1'b1 && die_b.m_flit_ready === 1'b1)
             : (die_a.m_flit_valid === 1'b1 && die_a.m_flit_ready === 1'b1)) begin
      seen++;
      if (seen == RAW_SKIP_BEATS) first = lclk_cycle;
      if (seen == beats - RAW_SKIP_BEATS) last = lclk_cycle;
    end
  end
  if (seen < beats)
    tb_error($sformatf("only %0d of %0d raw flit beats arrived at die %s", seen, beats,
                       at_b ? "B" : "A"));
  pct = last > first ? percent(real'(beats - 2 * RAW_SKIP_BEATS), real'(last - first)) : 0.0;
endtask

task automatic test_raw_throughput();
  bit ok;
  logic [31:0] power;
  int unsigned checked_ab = flit_ab.flits_checked;
  int unsigned checked_ba = flit_ba.flits_checked;
  int unsigned raw_ab = lane_ab.mon.messages[7];
  int unsigned raw_ba = lane_ba.mon.messages[7];
  real pct_ab;
  real pct_ba;
  reset_both();
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[2] = 1'b0;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  die_a.flit_sink.ready_pct = 100;
  die_b.flit_sink.ready_pct = 100;
  wait_lclk(200);

  die_a.flit_src.flit_send(RAW_FLITS);
  die_b.flit_src.flit_send(RAW_FLITS);
  fork
    raw_rate(1, 4 * RAW_FLITS, pct_ab);
    raw_rate(0, 4 * RAW_FLITS, pct_ba);
  join
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;

  $display("RESULT raw_throughput payload_pct=%0.1f target=85 ceiling=88.2 direction=A->B flits=%0d raw_messages=%0d",
           pct_ab, flit_ab.flits_checked - checked_ab, lane_ab.mon.messages[7] - raw_ab);
  $display("RESULT raw_throughput payload_pct=%0.1f target=85 ceiling=88.2 direction=B->A flits=%0d raw_messages=%0d",
           pct_ba, flit_ba.flits_checked - checked_ba, lane_ba.mon.messages[7] - raw_ba);
  if (flit_ab.flits_checked - checked_ab != RAW_FLITS || flit_ba.flits_checked - checked_ba != RAW_FLITS)
    tb_error($sformatf("raw flits checked %0d and %0d, %0d sent each way",
                       flit_ab.flits_checked - checked_ab, flit_ba.flits_checked - checked_ba,
                       RAW_FLITS));
  if (lane_ab.mon.messages[7] - raw_ab != RAW_FLITS || lane_ba.mon.messages[7] - raw_ba != RAW_FLITS)
    tb_error("RAW messages on the lanes differ from the flits sent");
  if (pct_ab < RAW_TARGET_PCT) tb_error("raw flit payload A to B below 85 percent of line rate");
  if (pct_ba < RAW_TARGET_PCT) tb_error("raw flit payload B to A below 85 percent of line rate");
endtask

// Die A streams 4 KiB packets to B while its 1 KiB writes find B's pool empty. B asks for a
// reclaim, and A may give back only the surplus of idle classes, so no release may carry ST rows
// while A's s_axis still offers beats.
task automatic test_reclaim_streaming();
  bit ok;
  logic [31:0] power;
  int slow_pct = 25;
  int slow_cycles = 3000;
  int wready_pct = 50;
  int pool_cap = -1;
  int gap_pct = 0;
  longint unsigned stream_first = 0;
  longint unsigned stream_last = 0;
  longint unsigned stream_end;
  longint unsigned writes_start = 0;
  int held_rows = 0;
  int peak_held = 0;
  int held_at_reclaim = -1;
  longint gap_max = 0;
  longint unsigned gap_at = 0;
  int gaps = 0;
  int st_releases = 0;
  int unsigned beats_ab = stream_ab.beats_checked;
  int unsigned writes_ab = axi_ab.writes_checked;
  int unsigned lms_before;
  int unsigned reclaims_before;
  real phase_pct;

  void'($value$plusargs("SLOW_PCT=%d", slow_pct));
  void'($value$plusargs("SLOW_CYCLES=%d", slow_cycles));
  void'($value$plusargs("WREADY=%d", wready_pct));
  void'($value$plusargs("POOL_CAP=%d", pool_cap));
  void'($value$plusargs("GAP_PCT=%d", gap_pct));
  reset_both();
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[2] = 1'b0;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
  if (pool_cap >= 0) begin
    logic [31:0] alloc;
    die_b.apb.apb_read(CD_CRD_ALLOC1, alloc);
    alloc[15:8] = 8'(pool_cap);
    die_a.apb.apb_write(CD_CRD_ALLOC1, alloc);
    die_b.apb.apb_write(CD_CRD_ALLOC1, alloc);
  end
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  wait_lclk(200);
  lms_before = lane_ab.mon.release_lms;
  reclaims_before = lane_ba.mon.reclaim_flits;

  // B's sink runs slow first, so ST borrows from the pool, then at full rate beside the writes
  die_b.stream_sink.tready_pct = slow_pct;
  die_a.stream_src.valid_gap_pct = gap_pct;
  for (int n = 0; n < RECLAIM_PACKETS; n++)
    die_a.stream_src.stream_send(8'(n % 4), 8'(n % 3), 8'h3C, 4096);

  fork
    begin
      longint unsigned last_message = lane_ab.mon.message_cycle[ST_CLASS];
      int granted = int'(lane_ba.mon.credit[ST_CLASS]);
      logic [7:0] last_credit = lane_ba.mon.credit[ST_CLASS];
      longint unsigned base_beats = die_b.stream_sink.beats;
      int next_message = lane_ab.mon.stream_message_beats.size();
      longint done_beats = 0;
      longint done_slots = 0;
      forever begin
        longint delivered;
        longint freed_slots;
        int freed;
        int released;
        @(posedge lclk);
        if (die_a.s_axis_tvalid === 1'b1 && die_a.s_axis_tready === 1'b1) begin
          if (stream_first == 0) stream_first = lclk_cycle;
          stream_last = lclk_cycle;
        end

        // Rows granted to ST and not yet freed by B's sink or released by A
        granted += int'(8'(lane_ba.mon.credit[ST_CLASS] - last_credit));
        last_credit = lane_ba.mon.credit[ST_CLASS];
        // A message's header and side slots are read with its first beat, then four per beat
        delivered = longint'(die_b.stream_sink.beats - base_beats);
        while (next_message < lane_ab.mon.stream_message_beats.size() &&
               delivered >= done_beats + lane_ab.mon.stream_message_beats[next_message]) begin
          done_beats += lane_ab.mon.stream_message_beats[next_message];
          done_slots += lane_ab.mon.stream_message_slots[next_message];
          next_message++;
        end
        freed_slots = done_slots;
        if (next_message < lane_ab.mon.stream_message_beats.size() && delivered > done_beats)
          freed_slots += lane_ab.mon.stream_message_slots[next_message] -
              4 * (lane_ab.mon.stream_message_beats[next_message] - (delivered - done_beats));
        freed = int'(freed_slots / 4);
        released = int'(lane_ab.mon.rows_released[ST_CLASS]);
        held_rows = granted - freed - released;
        if (held_rows > peak_held) peak_held = held_rows;
        if (held_at_reclaim < 0 && lane_ba.mon.reclaim_flits > reclaims_before)
          held_at_reclaim = held_rows;

        // ST message starts on A's lanes once writes share the link
        if (lane_ab.mon.message_cycle[ST_CLASS] != last_message) begin
          longint gap = longint'(lane_ab.mon.message_cycle[ST_CLASS]) - longint'(last_message);
          if (writes_start != 0 && last_message > writes_start && !die_a.stream_src.idle()) begin
            gaps++;
            if (gap > gap_max) begin
              gap_max = gap;
              gap_at = lane_ab.mon.message_cycle[ST_CLASS];
            end
          end
          last_message = lane_ab.mon.message_cycle[ST_CLASS];
        end
      end
    end
    begin
      wait_lclk(slow_cycles);
      die_b.stream_sink.tready_pct = 100;
      die_b.mem.wready_pct = wready_pct;
      writes_start = lclk_cycle;
      for (int n = 0; n < RECLAIM_WRITES; n++)
        die_a.axi.axi_write(8'(n % 8), REGION_STREAM + 48'(n * 1024), 15, 6, BURST_INCR);
      die_a.axi.wait_idle(DRAIN_CYCLES, ok);
      die_b.mem.wready_pct = 100;
      drain(DRAIN_CYCLES, ok);
      die_a.stream_src.valid_gap_pct = 0;
    end
  join_any
  disable fork;
  if (!ok) return;

  // Releases of ST rows while A's s_axis still offered stream beats or its last ST message had
  // not yet left
  stream_end = stream_last;
  if (lane_ab.mon.message_cycle[ST_CLASS] > stream_end) stream_end = lane_ab.mon.message_cycle[ST_CLASS];
  for (int n = 0; n < lane_ab.mon.release_cycle.size(); n++) begin
    longint unsigned when = lane_ab.mon.release_cycle[n];
    logic [39:0] rows = lane_ab.mon.release_rows[n];
    $display("RESULT reclaim_streaming release cycle=%0d rows_rd=%0d rows_wr=%0d rows_rsp=%0d rows_st=%0d rows_raw=%0d",
             when, rows[7:0], rows[15:8], rows[23:16], rows[31:24], rows[39:32]);
    if (rows[31:24] != 8'd0 && when >= stream_first && when <= stream_end) begin
      st_releases++;
      tb_error($sformatf("credit release at cycle %0d returns %0d ST rows while ST streams (expected 0)",
                         when, rows[31:24]));
    end
  end

  phase_pct = percent(real'(die_a.stream_src.bytes_sent),
                      real'(stream_last - stream_first + 1) * 64.0);
  $display("RESULT reclaim_streaming release_lms=%0d st_releases=%0d reclaim_flits=%0d first_reclaim=%0d stream=%0d..%0d last_st_message=%0d writes_from=%0d",
           lane_ab.mon.release_lms - lms_before, st_releases,
           lane_ba.mon.reclaim_flits - reclaims_before, lane_ba.mon.first_reclaim_cycle,
           stream_first, stream_last, lane_ab.mon.message_cycle[ST_CLASS], writes_start);
  $display("RESULT reclaim_streaming st_rows_peak=%0d st_rows_at_reclaim=%0d dedicated=%0d wr_starved_flits=%0d st_starved_flits=%0d",
           peak_held, held_at_reclaim, ST_DEDICATED_ROWS, lane_ab.mon.starved_flits[1],
           lane_ab.mon.starved_flits[ST_CLASS]);
  $display("RESULT reclaim_streaming st_gap_max=%0d at=%0d bound=%0d gaps=%0d stream_pct=%0.1f%s",
           gap_max, gap_at, st_gap_bound(), gaps, phase_pct, fec_fields());

  // The case must be reached
  if (lane_ba.mon.reclaim_flits == reclaims_before)
    tb_error("case not reached: B never set the reclaim request");
  else if (lane_ba.mon.first_reclaim_cycle > stream_last)
    tb_error("case not reached: the reclaim request came after the stream");
  if (held_at_reclaim <= ST_DEDICATED_ROWS)
    tb_error($sformatf("case not reached: ST held %0d rows at the reclaim request, no lent rows",
                       held_at_reclaim));
  if (gaps == 0) tb_error("case not reached: no ST message beside the writes");
  if (gap_max > st_gap_bound())
    tb_error($sformatf("ST message gap of %0d cycles at cycle %0d, bound %0d", gap_max, gap_at,
                       st_gap_bound()));
  if (stream_ab.beats_checked - beats_ab != RECLAIM_PACKETS * 64)
    tb_error($sformatf("%0d of %0d stream beats checked", stream_ab.beats_checked - beats_ab,
                       RECLAIM_PACKETS * 64));
  if (axi_ab.writes_checked - writes_ab != RECLAIM_WRITES)
    tb_error($sformatf("%0d of %0d writes checked", axi_ab.writes_checked - writes_ab,
                       RECLAIM_WRITES));
endtask

// One class of one direction made busy behind a slow consumer. When the pool is lent to an idle
// class, the sender must flag it starved, the receiver ask for a reclaim and the sender release
// credits, and the class must then send again (the step of cover_reclaim_*).
localparam int RECLAIM_SLOW_CYCLES = 4000;
localparam string CLASS_NAMES[5] = '{"RD", "WR", "RSP", "ST", "RAW"};
localparam int DEDICATED_ROWS[5] = '{1, 19, 17, 19, 5};

// Rows a class of the sender may still use beyond its dedicated allocation, from the lanes. It
// is exact only once the receiver has freed every row sent, so it is printed and not checked.
function automatic int spare_rows(bit from_b, int class_index);
  logic [7:0] grant = from_b ? lane_ab.mon.credit[class_index] : lane_ba.mon.credit[class_index];
  longint unsigned used = from_b
      ? lane_ba.mon.slots_sent[class_index] + 4 * lane_ba.mon.rows_released[class_index]
      : lane_ab.mon.slots_sent[class_index] + 4 * lane_ab.mon.rows_released[class_index];
  logic [9:0] avail = {grant, 2'b00} - 10'(used);
  return int'(avail) / 4 - DEDICATED_ROWS[class_index];
endfunction

function automatic string spare_text(bit from_b);
  string text = "";
  for (int c = 0; c < 5; c++) text = {text, $sformatf(" %s=%0d", CLASS_NAMES[c], spare_rows(from_b, c))};
  return text;
endfunction

task automatic reclaim_phase(input bit from_b, input int class_index, input bit check);
  bit ok;
  int unsigned starved_before = from_b ? lane_ba.mon.starved_flits[class_index]
                                       : lane_ab.mon.starved_flits[class_index];
  int unsigned reclaims_before = from_b ? lane_ab.mon.reclaim_flits : lane_ba.mon.reclaim_flits;
  int unsigned releases_before = from_b ? lane_ba.mon.release_lms : lane_ab.mon.release_lms;
  longint unsigned slots_before = from_b ? lane_ba.mon.slots_sent[class_index]
                                         : lane_ab.mon.slots_sent[class_index];
  longint unsigned phase_start = lclk_cycle;
  int unsigned starved;
  int unsigned reclaims;
  int unsigned releases;
  int unsigned served = 0;
  int unsigned reclaims_starved = 0;
  longint unsigned first_starved = 0;
  longint unsigned first_reclaim = 0;
  longint unsigned last_reclaim = 0;
  longint unsigned slow_end = 0;
  longint unsigned slow_slots = 0;
  longint unsigned pool_empty = 0;
  string label = $sformatf("%s %s", CLASS_NAMES[class_index], from_b ? "B->A" : "A->B");
  int arready_pct[2] = '{die_a.mem.arready_pct, die_b.mem.arready_pct};
  int wready_pct[2] = '{die_a.mem.wready_pct, die_b.mem.wready_pct};

  $display("RESULT reclaim_classes %s%s start=%0d spare rows%s", label, check ? "" : " (lends)",
           phase_start, spare_text(from_b));

  fork
    begin
      int unsigned seen_starved = starved_before;
      int unsigned seen_reclaims = reclaims_before;
      forever begin
        int unsigned starved_now;
        int unsigned reclaims_now;
        @(posedge lclk);
        starved_now = from_b ? lane_ba.mon.starved_flits[class_index]
                             : lane_ab.mon.starved_flits[class_index];
        reclaims_now = from_b ? lane_ab.mon.reclaim_flits : lane_ba.mon.reclaim_flits;
        if (starved_now != seen_starved && first_starved == 0) first_starved = lclk_cycle;
        if (reclaims_now != seen_reclaims) begin
          if (first_reclaim == 0) first_reclaim = lclk_cycle;
          last_reclaim = lclk_cycle;
          if (from_b ? lane_ba.mon.starved[class_index] : lane_ab.mon.starved[class_index])
            reclaims_starved++;
        end
        if (from_b ? tb_top.cover_served_ba[class_index] : tb_top.cover_served_ab[class_index])
          served++;
        seen_starved = starved_now;
        seen_reclaims = reclaims_now;
      end
    end
    begin
      // Slow consumer at the receiver, then a backlog at the sender
      case (class_index)
        0: begin
          // A free part of the pool serves all 128 reads (32 rows) without a reclaim, so ST
          // streams behind a slow sink until the pool is empty and then holds it while the reads
          // wait. ARREADY is low, so the AR queue of cd_axm fills and RD rows stay taken.
          int unsigned reclaims_seen = from_b ? lane_ab.mon.reclaim_flits : lane_ba.mon.reclaim_flits;
          if (from_b) die_a.stream_sink.tready_pct = 10;
          else die_b.stream_sink.tready_pct = 10;
          for (int n = 0; n < 16; n++)
            if (from_b) die_b.stream_src.stream_send(8'(n % 4), 8'd1, 8'h5A, 4096);
            else die_a.stream_src.stream_send(8'(n % 4), 8'd1, 8'h5A, 4096);
          for (int n = 0; n < RECLAIM_SLOW_CYCLES && reclaims_seen ==
               (from_b ? lane_ab.mon.reclaim_flits : lane_ba.mon.reclaim_flits); n++)
            @(posedge lclk);
          pool_empty = lclk_cycle;
          $display("RESULT reclaim_classes %s pool empty at %0d, spare rows%s", label, pool_empty,
                   spare_text(from_b));
          if (from_b) die_a.mem.arready_pct = 0;
          else die_b.mem.arready_pct = 0;
          for (int n = 0; n < 128; n++)
            if (from_b) die_b.axi.axi_read(8'(n % 8), REGION_RANDOM + 48'(n * 64), 0, 6, BURST_INCR);
            else die_a.axi.axi_read(8'(n % 8), REGION_RANDOM + 48'(n * 64), 0, 6, BURST_INCR);
        end
        1: begin
          if (from_b) die_a.mem.wready_pct = 5;
          else die_b.mem.wready_pct = 5;
          for (int n = 0; n < 48; n++)
            if (from_b) die_b.axi.axi_write(8'(n % 8), REGION_STREAM + 48'(n * 1024), 15, 6, BURST_INCR);
            else die_a.axi.axi_write(8'(n % 8), REGION_STREAM + 48'(n * 1024), 15, 6, BURST_INCR);
        end
        2: begin
          // R travels against the reads, so the reads start at the receiver of this direction
          if (from_b) die_a.axi.hold_rready = 1;
          else die_b.axi.hold_rready = 1;
          for (int n = 0; n < 48; n++)
            if (from_b) die_a.axi.axi_read(8'(n % 8), REGION_RANDOM + 48'(n * 1024), 15, 6, BURST_INCR);
            else die_b.axi.axi_read(8'(n % 8), REGION_RANDOM + 48'(n * 1024), 15, 6, BURST_INCR);
        end
        3: begin
          if (from_b) die_a.stream_sink.tready_pct = 10;
          else die_b.stream_sink.tready_pct = 10;
          for (int n = 0; n < 16; n++)
            if (from_b) die_b.stream_src.stream_send(8'(n % 4), 8'd1, 8'h5A, 4096);
            else die_a.stream_src.stream_send(8'(n % 4), 8'd1, 8'h5A, 4096);
        end
        default: begin
          if (from_b) die_a.flit_sink.ready_pct = 5;
          else die_b.flit_sink.ready_pct = 5;
          if (from_b) die_b.flit_src.flit_send(64);
          else die_a.flit_src.flit_send(64);
        end
      endcase
      wait_lclk(RECLAIM_SLOW_CYCLES);
      slow_end = lclk_cycle;
      slow_slots = (from_b ? lane_ba.mon.slots_sent[class_index]
                           : lane_ab.mon.slots_sent[class_index]) - slots_before;

      // Full rate again, and everything must arrive
      die_a.stream_sink.tready_pct = 100;
      die_b.stream_sink.tready_pct = 100;
      // ARREADY stays low until RD has sent after a release, so that only a loan can serve it
      if (class_index == 0)
        for (int n = 0; n < RECLAIM_SLOW_CYCLES && served == 0; n++) @(posedge lclk);
      die_a.mem.arready_pct = arready_pct[0];
      die_b.mem.arready_pct = arready_pct[1];
      die_a.mem.wready_pct = wready_pct[0];
      die_b.mem.wready_pct = wready_pct[1];
      die_a.axi.hold_rready = 0;
      die_b.axi.hold_rready = 0;
      die_a.flit_sink.ready_pct = 100;
      die_b.flit_sink.ready_pct = 100;
      drain(DRAIN_CYCLES, ok);
    end
  join_any
  disable fork;

  starved = (from_b ? lane_ba.mon.starved_flits[class_index]
                    : lane_ab.mon.starved_flits[class_index]) - starved_before;
  reclaims = (from_b ? lane_ab.mon.reclaim_flits : lane_ba.mon.reclaim_flits) - reclaims_before;
  releases = (from_b ? lane_ba.mon.release_lms : lane_ab.mon.release_lms) - releases_before;
  $display("RESULT reclaim_classes %s%s starved_flits=%0d reclaim_flits=%0d reclaims_while_starved=%0d release_lms=%0d served=%0d",
           label, check ? "" : " (lends)", starved, reclaims, reclaims_starved, releases, served);
  $display("RESULT reclaim_classes %s first_starved=%0d reclaims=%0d..%0d slow_end=%0d slots_while_slow=%0d",
           label, first_starved, first_reclaim, last_reclaim, slow_end, slow_slots);
  for (int n = int'(releases_before); n < (from_b ? lane_ba.mon.release_cycle.size()
                                                  : lane_ab.mon.release_cycle.size()); n++) begin
    logic [39:0] rows = from_b ? lane_ba.mon.release_rows[n] : lane_ab.mon.release_rows[n];
    $display("RESULT reclaim_classes %s release cycle=%0d rows_rd=%0d rows_wr=%0d rows_rsp=%0d rows_st=%0d rows_raw=%0d",
             label, from_b ? lane_ba.mon.release_cycle[n] : lane_ab.mon.release_cycle[n],
             rows[7:0], rows[15:8], rows[23:16], rows[31:24], rows[39:32]);
  end
  $display("RESULT reclaim_classes %s end=%0d spare rows%s", label, lclk_cycle, spare_text(from_b));
  if (!check) return;
  if (starved == 0) tb_error($sformatf("case not reached: %s never flagged starved", label));
  else if (reclaims_starved == 0)
    tb_error($sformatf("case not reached: no reclaim request while %s was starved", label));
  else if (releases == 0) tb_error($sformatf("case not reached: no credit release for %s", label));
  else if (served == 0)
    tb_error($sformatf("%s sent nothing after the release that answered its reclaim", label));
endtask

// Before each class, an idle class is left holding the pool: a stream behind a slow sink for
// every class but ST, and raw flits for ST. RD needs so few rows that its phase keeps the stream
// running until the pool is empty. POOL_CAP is raised above the 126 pool rows so that one class
// can empty it, and 236 is the largest cap that keeps WR and ST below 256 rows.
task automatic test_reclaim_classes();
  bit ok;
  logic [31:0] power;
  logic [31:0] alloc;
  reset_both();
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[2] = 1'b0;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
  die_a.apb.apb_read(CD_CRD_ALLOC1, alloc);
  alloc[15:8] = 8'd236;
  die_a.apb.apb_write(CD_CRD_ALLOC1, alloc);
  die_b.apb.apb_write(CD_CRD_ALLOC1, alloc);
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  wait_lclk(200);

  // WR, RD, RAW and ST from A, then RSP from B
  for (int step = 0; step < 5; step++) begin
    automatic bit from_b = step == 4;
    automatic int class_index = step == 0 ? 1 : step == 1 ? 0 : step == 2 ? 4 : step == 3 ? 3 : 2;
    reclaim_phase(from_b, class_index == 3 ? 4 : 3, 0);
    reclaim_phase(from_b, class_index, 1);
  end
endtask
