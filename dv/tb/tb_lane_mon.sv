// Transmit lane monitor: lane map, descrambling, flit framing, CRC and header checks

module tb_lane_mon (
    input logic         lclk,
    input logic [575:0] tx_data,
    input logic [ 35:0] tx_ack
);

  import tb_pkg::*;

  localparam int LANES = 18;
  localparam logic [31:0] SYNC_WORD = 32'h3C5A_A5C3;
  localparam logic [15:0] ALIGN_TAG = 16'hA11C;
  localparam logic [15:0] MARKER_TAG = 16'hDE5C;
  localparam logic [22:0] SEED_BASE = 23'h5A5A5A;

  string name = "mon";
  bit trace = 0;

  int dump_cycles = 0;
  int dump_left = 0;

  // Lane test pattern against this monitor's scrambler model
  bit lane_ltest[LANES];
  logic [22:0] ltest_state[LANES];
  int ltest_words[LANES];
  int unsigned ltest_blocks_good = 0;

  bit flit_trace = 0;

  initial begin
    trace = $test$plusargs("LANE_TRACE");
    flit_trace = $test$plusargs("FLIT_TRACE");
    void'($value$plusargs("LANE_DUMP=%d", dump_cycles));
  end

  // FEC option: the parity of every flit against our own encoder, and a far receiver that
  // corrects as the specification's decoder does
  import "DPI-C" function void tb_rs_parity(
    input bit [2047:0] flit,
    output bit [127:0] parity
  );
  import "DPI-C" function int tb_rs_decode(
    input bit [2047:0] flit,
    output bit [2047:0] fixed,
    output int bad_codewords
  );
  import "DPI-C" function int tb_rs_byte(
    input int codeword,
    input int symbol
  );
  import "DPI-C" function int tb_rs_cancel(
    input int symbol_a,
    input int symbol_b,
    input int value_a
  );
  import "DPI-C" function int tb_rs_galois_check(input string command);

  localparam int PARITY_FIRST = 236;
  bit fec = 0;
  // Damage chosen by fer and the corrupt_ settings takes two symbols of one codeword
  bit uncorrectable = 0;
  logic [127:0] flit_parity;
  int unsigned parity_checked = 0;
  int unsigned rx_fec_corrected = 0;
  int unsigned rx_fec_uncorrected = 0;
  int unsigned rx_fec_dropped = 0;
  // Decoder counts up to the window that completes the receiver's own error run
  int unsigned rx_fec_corrected_counted = 0;
  int unsigned rx_fec_uncorrected_counted = 0;
  int unsigned rx_framing_losses = 0;
  int unsigned uncorrectable_made = 0;

  // Window log, kept while log_windows is set: the transmit cycle of each window's last word
  // and what it adds to the far receiver's CRC and FEC counters
  bit log_windows = 0;
  longint unsigned window_end[$];
  int unsigned window_symbols[$];
  bit window_uncorrectable[$];
  bit window_crc_error[$];
  longint unsigned rx_stamp = 0;
  int unsigned rx_window_symbols = 0;

  // Logical lane 0 leaving data mode at the transmitter
  bit lane_zero_data = 0;
  int unsigned data_exits = 0;
  longint unsigned data_exit_cycle = 0;

  // Our code against galois: 16 flits encoded and decoded by the script beside this file
  function automatic int code_check(int seed);
    string here = `__FILE__;
    int slash = -1;
    for (int k = 0; k < here.len(); k++) if (here[k] == "/") slash = k;
    here = slash < 0 ? "." : here.substr(0, slash - 1);
    return tb_rs_galois_check($sformatf("python3 %s/tb_rs_galois.py %0d 16", here, seed));
  endfunction

  // Directed FEC damage. Each of the next symbol_flits data flits takes one symbol error in
  // each of symbol_codewords codewords (wire byte 0 kept, so the flit is framed), and the next
  // data flit after type_error is set takes one bit error in its type byte.
  int symbol_flits = 0;
  int symbol_codewords = 1;
  int unsigned symbols_made = 0;
  bit type_error = 0;
  int unsigned type_errors_made = 0;

  // Flit error injection, handed to the lane model that owns this monitor
  real fer = 0.0;
  typedef struct {
    longint unsigned when;
    int lane;
    logic [31:0] mask;
  } flip_t;
  flip_t flip_queue[$];

  // Directed damage: corrupt the next flit of this kind once
  int corrupt_kind = 0;
  int unsigned directed_corruptions = 0;

  // More directed damage. A burst corrupts every flit until the far receiver has framed that
  // many, and a dropped flit is turned into idle beats by XORing each word with its clear value.
  int corrupt_burst = 0;
  int corrupt_seq = -1;
  bit corrupt_replay_head = 0;
  int drop_kinds = 0;
  int drop_flits = 0;
  int drop_ack_from = -1;
  int corrupt_lm = 0;
  bit corrupt_after_nak = 0;
  bit corrupt_next_data = 0;
  int nak_ahead = -1;
  int unsigned naks_ahead = 0;
  int unsigned flits_dropped = 0;
  int unsigned naks_dropped = 0;
  int drop_seq = -1;

  // Framing damage. A slip zeroes the type byte of a data flit whose beat 1 also starts with a
  // zero byte and that is followed back to back, so the far receiver frames two beats late. A
  // false start turns an idle beat into a flit start, either in a gap of twelve idle beats or
  // right before a back-to-back run of flits.
  int slip_flits = 0;
  int unsigned slips_made = 0;
  longint slip_start = -1;
  logic [7:0] slip_type;
  int false_start_gap = 0;
  int false_start_run = 0;
  int unsigned false_starts_made = 0;
  longint run_first = -1;

  // Width switch flips: one bit of byte 0 of an idle word on logical lane 0 per width change,
  // the changes to each width in turn before and after the switch SYNC. Before it, the word is
  // one of the first 12 beats' worth of cycles after the LM flit. After it, the word is at a beat phase other than 0 where
  // the width has one, and at x16 an idle beat with three idle beats behind it, so that the false
  // window it opens holds no flit.
  bit phase_flip = 0;
  int unsigned phase_turns[3] = '{0, 0, 0};
  bit post_wanted = 0;
  bit pre_open = 0;
  int pre_count = 0;
  int pre_target = 0;
  int pre_width = 0;
  int unsigned pre_flips_made[3];
  int unsigned pre_flips_landed[3];
  int unsigned pre_missed[3];
  bit phase_open = 0;
  bit phase_aimed = 0;
  longint unsigned phase_sync = 0;
  int phase_width = 0;
  int phase_target = 0;
  longint phase_held = -1;
  int phase_idle = 0;
  int unsigned phase_switches[3];
  int unsigned phase_flips_made[3];
  int unsigned phase_flips_landed[3];
  int unsigned phase_missed[3];
  int phase_idle_max[3];

  // MARKER flips: one bit of the count field of the marker_index-th MARKER word on logical lane
  // marker_lane in the next MARKER run, and the run on logical lane 0 from its first MARKER to SYNC
  bit marker_flip = 0;
  int marker_lane = 0;
  int marker_index = 3;
  int unsigned marker_flips_made = 0;
  int unsigned marker_flips_landed = 0;
  longint unsigned marker_flip_cycle = 0;
  int markers_seen[LANES];
  longint marker_start = -1;
  int marker_count = 0;
  int marker_run = 0;
  int marker_words = 0;
  longint unsigned marker_sync_cycle = 0;

  // Directed flips on their way to the far receiver, checked there against the damage it got
  typedef struct {
    longint unsigned when;
    int lane;
    bit marker;
    bit early;
    int width_index;
  } aimed_flip_t;
  aimed_flip_t aimed[$];

  // Delay line on the clear words, started at the next flit of kind delay_kind. It ends at an
  // idle run long enough to keep delay_idle_min idle beats on the wire, so a replay keeps its gap.
  int delay_cycles = 0;
  int delay_kind = 0;
  int delay_idle_min = 6;
  bit delay_on = 0;
  int unsigned delays_made = 0;
  logic [511:0] delay_line[$];

  // Far receiver, framed from the beats as they arrive: the clear words seen here with the lane
  // model's damage added. The lane model reports every word it changed and runs rx_frame once
  // every lane has delivered a cycle.
  localparam int HISTORY = 128;
  typedef struct {
    longint unsigned stamp;
    bit restart;
    bit reseed;
    int sync_width;
    bit valid[16];
    logic [31:0] word[16];
    int physical[16];
    bit eidle[16];
    int tx_beat;
  } history_t;
  history_t history[HISTORY];
  logic [31:0] rx_damage[longint unsigned];

  bit rx_on = 0;
  int rx_width = 16;
  int rx_phase = 0;
  longint unsigned rx_count = 0;
  logic [511:0] rx_beat;
  bit rx_beat_unknown = 0;
  // A descrambled word the model cannot know in the type byte almost surely starts a window
  bit rx_type_unknown = 0;
  // Cycles the far receiver stayed in data mode on damaged zero words after lane 0 left it
  int unsigned beats_after_exit = 0;
  int rx_beat_tx = -1;
  bit rx_in_window = 0;
  int rx_window_beats = 0;
  logic [2047:0] rx_window;
  bit rx_window_unknown = 0;
  bit rx_window_uncorrectable = 0;
  int rx_window_tx = -1;
  bit rx_discarding = 0;
  int rx_zero_beats = 0;
  int rx_error_run = 0;
  logic [7:0] rx_expected = 8'd0;

  int unsigned rx_windows = 0;
  int unsigned rx_crc_errors = 0;
  int unsigned rx_crc_after_request = 0;
  // Failed windows the receiver counts: after the error that completes its own run it frames
  // nothing until data resumes after SYNC
  int unsigned rx_crc_counted = 0;
  bit rx_run_requested = 0;
  int unsigned rx_retrain_requests = 0;
  int unsigned rx_accepted = 0;
  int unsigned rx_late_windows = 0;
  int unsigned rx_false_windows = 0;
  int unsigned rx_garbled_windows = 0;
  int unsigned naks_delivered = 0;
  int unsigned naks_into_discard = 0;

  // Idle beats in front of each replay
  int idle_cycles = 0;
  int unsigned short_replay_gaps = 0;
  int min_replay_gap = 1000;
  int unsigned replays_cut = 0;
  int unsigned nak_then_replay = 0;
  int last_kind = 0;
  bit last_was_replay = 0;
  logic [7:0] last_nak_ack = 8'hFF;
  longint unsigned last_nak_cycle = 0;
  int unsigned lm_flits = 0;
  int unsigned lm_replayed = 0;
  logic [7:0] last_lm_seq = 8'h00;
  bit replay_wrapped = 0;

  // Raise the cumulative credits of one class in the next flit header and fix its CRC
  int credit_boost = 0;
  int credit_boost_class = 3;

  // Set by a test before a reset or OFF, so the next training restarts sequence tracking
  bit reinit_pending = 0;

  // Copy the last data flit into the next four idle beats, so the far receiver sees a duplicate
  bit inject_duplicate = 0;
  longint unsigned duplicate_cycle = 0;
  logic [2047:0] last_data_flit = '0;

  // Set by a test while a reset of the transmitting die may cut a flit
  bit allow_cut = 0;

  // A flit cut by the lanes leaving data mode is judged later: a retrain may cut one, because
  // the full replay after it restores every data flit, so it is an error only if no ALIGN follows
  bit cut_pending = 0;
  longint unsigned cut_cycle = 0;
  string cut_reason;
  int unsigned flits_cut = 0;

  // Lane state
  bit lane_data[LANES];
  bit lane_mapped[LANES];
  bit lane_aligning[LANES];
  int lane_logical[LANES];
  logic [22:0] lane_scrambler[LANES];
  int logical_to_physical[16];
  int width = 16;
  int link_width = 16;
  int wire_width = 16;
  int seq_width[256];
  int lm_width[256];
  bit flit_dropped = 0;
  bit flit_corrupted = 0;

  // Framing
  bit in_flit = 0;
  int flit_cycle = 0;
  logic [2047:0] flit;
  longint unsigned flit_start = 0;

  // Sequence tracking
  logic [7:0] next_seq = 8'd0;
  logic [7:0] last_data_seq = 8'hFF;
  logic [1919:0] sent_payload[256];
  bit sent_valid[256];
  int message_left = 0;
  bit width_change_pending = 0;
  logic [7:0] width_change_seq;
  int width_old = 16;
  int width_new = 16;
  bit switch_due = 0;
  logic [7:0] switch_lm_seq;

  // Counters and header history
  int unsigned flits = 0;
  int unsigned data_flits = 0;
  int unsigned control_flits = 0;
  int unsigned naks = 0;
  int unsigned replays = 0;
  int unsigned replayed_flits = 0;
  int unsigned flits_corrupted = 0;

  int unsigned syncs = 0;
  int unsigned aligns = 0;
  int unsigned width_changes = 0;
  int unsigned trainings = 0;
  int unsigned corrupted_kind[4] = '{0, 0, 0, 0};
  int unsigned messages[8];
  longint unsigned slots_sent[5];
  longint unsigned message_cycle[5];
  logic [7:0] credit[5];
  longint unsigned credit_cycle[5];
  logic [7:0] last_ack = 8'hFF;
  longint unsigned last_flit_cycle = 0;
  longint unsigned busy_cycles = 0;
  longint unsigned cycle = 0;

  // Slots, R messages and credit releases of first transmissions
  int unsigned new_data_flits = 0;
  longint unsigned slots_used = 0;
  int unsigned r_messages = 0;
  int unsigned r_segments = 0;
  int unsigned r_reads = 0;
  int unsigned release_lms = 0;
  int stream_message_beats[$];
  int stream_message_slots[$];
  logic [127:0] stream_message_headers[$];
  longint unsigned stream_message_start[$];
  longint unsigned rows_released[5];
  longint unsigned release_cycle[$];
  logic [39:0] release_rows[$];
  // Headers of every class's messages in order, kept while keep_log is set
  logic [127:0] class_headers[5][$];

  // Flags in the header of every good flit
  bit reclaim = 0;
  logic [4:0] starved = '0;
  int unsigned reclaim_flits = 0;
  longint unsigned first_reclaim_cycle = 0;
  int unsigned starved_flits[5];

  // Every good flit in order, kept only while a test sets keep_log
  bit keep_log = 0;
  flit_entry_t flit_log[$];
  realtime flit_start_time = 0.0;
  int flit_repeat = 1;

  // Read by the cover points: control flits whose credits moved, width changes by old and new
  // width (index 0 for x16, 1 for x8, 2 for x4)
  int unsigned control_credit_updates = 0;
  int unsigned width_pairs[3][3];

  initial begin
    for (int p = 0; p < LANES; p++) begin
      lane_data[p] = 0;
      lane_mapped[p] = 0;
      lane_aligning[p] = 0;
      lane_ltest[p] = 0;
      ltest_words[p] = 0;
      lane_logical[p] = 0;
      lane_scrambler[p] = '0;
      markers_seen[p] = 0;
    end
    for (int l = 0; l < 16; l++) logical_to_physical[l] = l;
    for (int s = 0; s < 256; s++) begin
      sent_valid[s] = 0;
      seq_width[s] = 16;
      lm_width[s] = 0;
    end
    for (int c = 0; c < 8; c++) messages[c] = 0;
    for (int w = 0; w < 3; w++) for (int v = 0; v < 3; v++) width_pairs[w][v] = 0;
    for (int w = 0; w < 3; w++) begin
      phase_switches[w] = 0;
      phase_flips_made[w] = 0;
      phase_flips_landed[w] = 0;
      phase_missed[w] = 0;
      phase_idle_max[w] = 0;
      pre_flips_made[w] = 0;
      pre_flips_landed[w] = 0;
      pre_missed[w] = 0;
    end
    for (int c = 0; c < 5; c++) begin
      slots_sent[c] = 0;
      message_cycle[c] = 0;
      credit[c] = 0;
      credit_cycle[c] = 0;
      rows_released[c] = 0;
      starved_flits[c] = 0;
    end
  end

  function automatic logic [7:0] flit_byte(int k);
    return flit[8*k+:8];
  endfunction

  // Payload byte q sits at wire byte q+8, or q+12 past the first CRC
  function automatic logic [1919:0] payload_of();
    logic [1919:0] payload;
    for (int q = 0; q < 240; q++) payload[8*q+:8] = flit_byte(q < 116 ? q + 8 : q + 12);
    return payload;
  endfunction

  // Slots of a message from its header, -1 for an unknown opcode
  function automatic int message_slots(logic [127:0] header, output int class_index);
    int beats;
    int side;
    class_index = -1;
    case (header[7:0])
      8'h01: begin
        class_index = 0;
        return 1;
      end
      8'h02: begin
        class_index = 1;
        beats = int'(header[104:101]) + 1;
        side = header[105] ? (beats + 1) / 2 : 0;
        return 1 + side + 4 * beats;
      end
      8'h03: begin
        class_index = 1;
        beats = int'(header[11:8]) + 1;
        side = header[12] ? (beats + 1) / 2 : 0;
        return 1 + side + 4 * beats;
      end
      8'h04: begin
        class_index = 2;
        beats = 0;
        for (int s = 0; s <= int'(header[9:8]); s++) beats += int'(header[10+24*s+18+:4]) + 1;
        return 1 + 4 * beats;
      end
      8'h05:   return 1;
      8'h06: begin
        class_index = 3;
        beats = int'(header[35:32]) + 1;
        side = header[36] ? (beats + 1) / 2 : 0;
        return 1 + side + 4 * beats;
      end
      8'h07: begin
        class_index = 4;
        return 17;
      end
      8'h08:   return 1;
      default: return -1;
    endcase
  endfunction

  function automatic void parse_messages(logic [1919:0] payload, logic [7:0] seq);
    // Slot 14 holds the parity with FEC on, so a message goes on at slot 0 of the next flit
    int slots_per_flit = fec ? 14 : 15;
    int used = slots_per_flit;
    new_data_flits++;
    for (int s = 0; s < slots_per_flit; s++) begin
      logic [127:0] slot = payload[128*s+:128];
      int slots;
      int class_index;
      if (message_left > 0) begin
        message_left--;
        continue;
      end
      if (slot[7:0] == 8'h00) begin
        used = s;
        for (int t = s; t < slots_per_flit; t++) begin
          if (payload[128*t+:128] != '0) begin
            tb_error($sformatf("%s flit %0d slot %0d is not zero after the end opcode", name, seq, t
                     ));
            break;
          end
        end
        break;
      end
      slots = message_slots(slot, class_index);
      if (slots < 0) begin
        tb_error($sformatf("%s flit %0d slot %0d has unknown opcode %h", name, seq, s, slot[7:0]));
        message_left = 0;
        used = s;
        break;
      end
      messages[slot[7:0]%8]++;
      if (slot[7:0] == 8'h06) begin
        stream_message_beats.push_back(int'(slot[35:32]) + 1);
        stream_message_slots.push_back(slots);
        stream_message_headers.push_back(slot);
        stream_message_start.push_back(flit_start);
      end
      if (slot[7:0] == 8'h04) begin
        r_messages++;
        for (int g = 0; g <= int'(slot[9:8]); g++) begin
          r_segments++;
          if (slot[10+24*g+22]) r_reads++;
        end
      end
      if (slot[7:0] == 8'h08 && slot[15:8] == 8'h01) begin
        release_lms++;
        for (int c = 0; c < 5; c++) rows_released[c] += longint'(slot[8*(2+c)+:8]);
        release_cycle.push_back(flit_start);
        release_rows.push_back(slot[55:16]);
        if (trace)
          tb_note($sformatf("%s credit release in flit %0d: rows %h", name, seq, slot[55:16]));
      end
      if (class_index >= 0) begin
        if (keep_log) class_headers[class_index].push_back(slot);
        slots_sent[class_index] += slots;
        message_cycle[class_index] = flit_start;
      end
      if (slot[7:0] == 8'h08 && slot[15:8] == 8'h02) begin
        width_change_pending = 1;
        width_change_seq = seq;
        width_old = width;
        width_new = slot[17:16] == 2'd0 ? 16 : slot[17:16] == 2'd1 ? 8 : 4;
        lm_width[seq] = width_new;
        lm_flits++;
        last_lm_seq = seq;
        dump_left = dump_cycles;
        if (corrupt_lm > 0) begin
          flip_t flip;
          flip.when = flit_start + longint'(4 * (16 / width) - 1);
          flip.lane = logical_to_physical[1];
          flip.mask = 32'h0001_0000;
          flip_queue.push_back(flip);
          flits_corrupted++;
          directed_corruptions++;
          corrupt_lm--;
        end
        if (trace) tb_note($sformatf("%s width LM in flit %0d: x%0d to x%0d", name, seq, width, width_new));
      end
      message_left = slots - 1;
    end
    slots_used += longint'(used);
  endfunction

  function automatic void data_flit_done();
    logic [7:0] seq = flit_byte(1);
    logic [1919:0] payload = payload_of();
    data_flits++;
    last_data_flit = flit;
    if (fec) last_data_flit[8*PARITY_FIRST+:128] = flit_parity;
    if (seq == next_seq) begin
      if (last_was_replay && last_data_seq != 8'(next_seq - 8'd1)) replays_cut++;
      last_was_replay = 0;
      sent_payload[seq] = payload;
      sent_valid[seq] = 1;
      sent_valid[8'(seq+8'd64)] = 0;
      seq_width[seq] = width;
      lm_width[seq] = 0;
      parse_messages(payload, seq);
      next_seq = seq + 8'd1;
    end else if (8'(next_seq - seq) <= 8'd32) begin
      if (replay_skip(seq)) replays_cut++;
      else if (seq != 8'(last_data_seq + 8'd1)) replays++;
      else if (seq == 8'd0) replay_wrapped = 1;
      replayed_flits++;
      last_was_replay = 1;
      if (lm_width[seq] != 0) lm_replayed++;
      if (!sent_valid[seq] || sent_payload[seq] != payload)
        tb_error($sformatf("%s replayed flit %0d differs from the first transmission", name, seq));
    end else begin
      tb_error($sformatf("%s data flit sequence %0d, expected %0d or a replay", name, seq, next_seq
               ));
      next_seq = seq + 8'd1;
    end
    last_data_seq = seq;

    // A width LM sets the width of the flits after it in sequence order
    wire_width = width;
    if (lm_width[seq] != 0 && lm_width[seq] != width) begin
      switch_due = 1;
      switch_lm_seq = seq;
    end
    if (lm_width[seq] != 0) begin
      if (seq == 8'(next_seq - 8'd1) && lm_width[seq] != link_width) begin
        width_changes++;
        width_pairs[width_index(link_width)][width_index(lm_width[seq])]++;
      end
      link_width = lm_width[seq];
    end else link_width = seq_width[seq];
    if (8'(next_seq - width_change_seq) > 8'd64) width_change_pending = 0;
  endfunction

  function automatic int width_index(int lanes);
    return lanes == 16 ? 0 : lanes == 8 ? 1 : 2;
  endfunction

  // An ACK that arrives during a replay removes the flits it covers, so the replay may jump
  // forward with no idle beats; only a jump back starts a new replay
  function automatic bit replay_skip(logic [7:0] seq);
    return last_was_replay && seq != 8'(last_data_seq + 8'd1) &&
        8'(seq - last_data_seq) < 8'd32 && 8'(next_seq - seq) <= 8'd32;
  endfunction

  // Width of a flit from its first word: a replayed data flit keeps the width it first went at,
  // a new one takes the width after the last LM, and a control flit the width on the wire
  function automatic int width_of_flit(logic [31:0] first_word);
    logic [7:0] seq = first_word[15:8];
    if (first_word[1:0] != 2'd1) return wire_width;
    if (seq != next_seq && 8'(next_seq - seq) <= 8'd32) return seq_width[seq];
    return link_width;
  endfunction

  // Damage chosen at the first word of a flit, which holds its type, sequence number and ACK
  function automatic void choose_damage(logic [31:0] first_word);
    int kind = int'(first_word[1:0]);
    logic [7:0] seq = first_word[15:8];
    logic [7:0] ack = first_word[23:16];
    bit replay_head;
    replay_head = kind == 1 && seq != next_seq && 8'(next_seq - seq) <= 8'd32 &&
        seq != 8'(last_data_seq + 8'd1) && !replay_skip(seq);
    flit_dropped = 0;
    flit_corrupted = 0;

    // Only idle beats between a width LM and its switch, unless a replay goes back to the LM
    if (switch_due) begin
      if (kind == 1 && seq != next_seq && 8'(switch_lm_seq - seq) < 8'd32) switch_due = 0;
      else begin
        tb_error($sformatf("%s flit type %h seq %0d between the width LM in flit %0d and the switch",
                           name, first_word[7:0], seq, switch_lm_seq));
        switch_due = 0;
      end
    end

    if (kind == 1 && replay_head) begin
      if (last_kind == 3) nak_then_replay++;
      if (idle_cycles < 6 * (16 / width)) short_replay_gaps++;
      if (idle_cycles / (16 / width) < min_replay_gap) min_replay_gap = idle_cycles / (16 / width);
    end

    // An idle beat turned into a flit header ahead of a new data flit: the far receiver frames
    // a flit that fails CRC and NAKs with an ACK below it, then takes the data flit after four
    // zero beats. The flip lands 8 + nak_ahead cycles back, within the lane delay.
    if (nak_ahead >= 0 && kind == 1 && seq == next_seq && width == 16 &&
        idle_cycles >= 8 + nak_ahead) begin
      flip_t flip;
      flip.when = cycle - longint'(8 + nak_ahead);
      flip.lane = logical_to_physical[0];
      flip.mask = 32'h0000_0002;
      flip_queue.push_back(flip);
      naks_ahead++;
      directed_corruptions++;
      nak_ahead = -1;
    end

    // False start right before a run, placed once the second flit of the run begins
    if (idle_cycles > 0) run_first = longint'(cycle);
    else if (false_start_run > 0 && width == 16 && run_first >= 0 &&
             longint'(cycle) == run_first + 4) begin
      flip_t flip;
      flip.when = longint'(run_first) - 1;
      flip.lane = logical_to_physical[0];
      flip.mask = 32'h0000_0002;
      flip_queue.push_back(flip);
      false_starts_made++;
      false_start_run--;
      directed_corruptions++;
    end

    // Slip chosen at the end of the previous flit, placed now that this one follows it
    if (slip_start >= 0) begin
      if (longint'(cycle) == slip_start + 4 && width == 16) begin
        flip_t flip;
        flip.when = longint'(slip_start);
        flip.lane = logical_to_physical[0];
        flip.mask = {24'h0, slip_type};
        flip_queue.push_back(flip);
        slips_made++;
        slip_flits--;
        directed_corruptions++;
        tb_note($sformatf("%s type byte of the flit at cycle %0d zeroed", name, slip_start));
      end
      slip_start = -1;
    end

    if (delay_cycles > 0 && !delay_on && kind == delay_kind && width == 16) begin
      delay_on = 1;
      delays_made++;
      for (int d = 0; d < delay_cycles; d++) delay_line.push_back('0);
      tb_note($sformatf("%s flits delayed by %0d cycles from a flit of kind %0d", name,
                        delay_cycles, kind));
    end

    if ((drop_flits != 0 && drop_kinds[kind] &&
         (drop_ack_from < 0 || 8'(ack - 8'(drop_ack_from)) < 8'd128)) ||
        (drop_seq >= 0 && kind == 1 && seq == 8'(drop_seq))) begin
      if (drop_seq >= 0 && kind == 1 && seq == 8'(drop_seq)) drop_seq = -1;
      else if (drop_flits > 0) drop_flits--;
      flit_dropped = 1;
      flits_dropped++;
      if (kind == 3) naks_dropped++;
      return;
    end

    if (fer > 0.0 && real'($urandom) / 4294967296.0 < fer) flit_corrupted = 1;
    if (corrupt_kind != 0 && kind == corrupt_kind) begin
      flit_corrupted = 1;
      corrupt_kind = 0;
      directed_corruptions++;
    end
    // A burst damages every flit until the far receiver has judged that many
    // of them, so a retrain is due however the damaged flits fall into discards
    if (corrupt_burst > 0) begin
      flit_corrupted = 1;
      directed_corruptions++;
    end
    if (corrupt_seq >= 0 && kind == 1 && seq == 8'(corrupt_seq)) begin
      flit_corrupted = 1;
      corrupt_seq = -1;
      directed_corruptions++;
    end
    if (corrupt_next_data && kind == 1) begin
      flit_corrupted = 1;
      corrupt_next_data = 0;
      directed_corruptions++;
    end
    if (corrupt_replay_head && replay_head) begin
      flit_corrupted = 1;
      corrupt_replay_head = 0;
      directed_corruptions++;
    end

    if (symbol_flits > 0 && kind == 1) begin
      bit taken[8] = '{default: 0};
      int count = symbol_codewords < 1 ? 1 : symbol_codewords > 8 ? 8 : symbol_codewords;
      for (int n = 0; n < count; n++) begin
        int codeword;
        int symbol;
        do codeword = $urandom % 8; while (taken[codeword]);
        taken[codeword] = 1;
        do symbol = $urandom % 32; while (tb_rs_byte(codeword, symbol) == 0);
        flip_wire_byte(cycle, 16 / width, tb_rs_byte(codeword, symbol), 8'(1 + $urandom % 255));
        symbols_made++;
      end
      symbol_flits--;
      directed_corruptions++;
    end

    // Clearing the type byte leaves the flit framed only through the set bits of bytes 1 to 7
    if (type_error && kind == 1) begin
      logic [7:0] mask = $countones(first_word[31:8]) >= 2 ? first_word[7:0] & -first_word[7:0]
                                                             : 8'h80;
      flip_wire_byte(cycle, 16 / width, 0, mask);
      type_error = 0;
      type_errors_made++;
      directed_corruptions++;
      tb_note($sformatf("%s type byte %h of flit %0d sent as %h", name, first_word[7:0], seq,
                        first_word[7:0] ^ mask));
    end

    if (flit_corrupted && fec && uncorrectable) begin
      two_symbol_error(cycle, 16 / width);
      corrupted_kind[kind]++;
    end else if (flit_corrupted) begin
      flip_t flip;
      int repeat_count = 16 / width;
      int offset = $urandom % (4 * repeat_count);
      int lane = $urandom % width;
      // Keep the type byte of every beat, so that the far receiver frames the damaged flit
      if (lane == 0 && offset % repeat_count == 0) lane = 1 + $urandom % (width - 1);
      flip.when = cycle + longint'(offset);
      flip.lane = logical_to_physical[lane];
      flip.mask = 32'h1 << ($urandom % 32);
      flip_queue.push_back(flip);
      flits_corrupted++;
      corrupted_kind[kind]++;
    end
  endfunction

  // Flip bits of wire byte b of the flit that starts in cycle `start`
  function automatic void flip_wire_byte(longint unsigned start, int repeat_count, int b,
                                         logic [7:0] value);
    flip_t flip;
    int word_index = (b % 64) / 4;
    flip.when = start + longint'((b / 64) * repeat_count + word_index % repeat_count);
    flip.lane = logical_to_physical[word_index/repeat_count];
    flip.mask = 32'(value) << (8 * (b % 4));
    flip_queue.push_back(flip);
  endfunction

  // Two symbol errors in one codeword that leave S1 zero, which no receiver can correct. The
  // type bytes of the beats stay clear, so the far receiver frames the flit.
  function automatic void two_symbol_error(longint unsigned start, int repeat_count);
    int codeword = $urandom % 8;
    int symbol_a;
    int symbol_b;
    int value_a = 1 + $urandom % 255;
    int value_b;
    do symbol_a = $urandom % 32; while (tb_rs_byte(codeword, symbol_a) % 64 == 0);
    do symbol_b = $urandom % 32; while (symbol_b == symbol_a || tb_rs_byte(codeword, symbol_b) % 64 == 0);
    value_b = tb_rs_cancel(symbol_a, symbol_b, value_a);
    flip_wire_byte(start, repeat_count, tb_rs_byte(codeword, symbol_a), 8'(value_a));
    flip_wire_byte(start, repeat_count, tb_rs_byte(codeword, symbol_b), 8'(value_b));
    flits_corrupted++;
    uncorrectable_made++;
  endfunction

  function automatic void flit_done();
    logic [ 7:0] kind = {6'b0, flit[1:0]};
    logic [31:0] crc_low;
    logic [31:0] crc_high;
    bit credit_moved = 0;

    // With FEC the CRC fields and the slots are those of the flit with its parity bytes zero
    if (fec) begin
      logic [127:0] expected;
      flit_parity = flit[8*PARITY_FIRST+:128];
      flit[8*PARITY_FIRST+:128] = '0;
      tb_rs_parity(flit, expected);
      parity_checked++;
      if (flit_parity != expected)
        tb_error($sformatf("%s flit type %h seq %0d: parity %h, our encoder gives %h", name,
                           flit_byte(0), flit_byte(1), flit_parity, expected));
    end
    crc_low  = tb_crc32(flit, 0, 124, 0);
    crc_high = tb_crc32(flit, 128, 124, crc_low);
    flits++;
    last_flit_cycle = cycle;
    if (trace && flits <= 8 || flit_trace)
      tb_note($sformatf(
              "%s flit type %h seq %0d ack %0d", name, flit_byte(0), flit_byte(1), flit_byte(2)));
    if (flit[8*124+:32] != crc_low || flit[8*252+:32] != crc_high) begin
      tb_error($sformatf(
               "%s flit type %h seq %0d: CRC %h %h, zlib gives %h %h",
               name,
               flit_byte(
                   0
               ),
               flit_byte(
                   1
               ),
               flit[8*124+:32],
               flit[8*252+:32],
               crc_low,
               crc_high
               ));
      return;
    end
    if (kind == 0) begin
      tb_error($sformatf("%s flit with kind zero, type byte %h", name, flit_byte(0)));
      return;
    end

    // Header fields apply to every good flit
    last_ack = flit_byte(2);
    reclaim = flit[2];
    starved = flit[7:3];
    if (flit[2]) begin
      if (reclaim_flits == 0) first_reclaim_cycle = flit_start;
      reclaim_flits++;
    end
    for (int c = 0; c < 5; c++) if (flit[3+c]) starved_flits[c]++;
    for (int c = 0; c < 5; c++) begin
      if (credit[c] != flit_byte(3 + c)) begin
        credit[c] = flit_byte(3 + c);
        credit_cycle[c] = flit_start;
        if (kind != 1) credit_moved = 1;
      end
    end
    if (credit_moved) control_credit_updates++;

    last_kind = int'(kind);
    if (kind == 1) data_flit_done();
    else begin
      log_flit(0, 0);
      control_flits++;
      if (kind == 3) begin
        naks++;
        last_nak_ack = flit_byte(2);
        last_nak_cycle = flit_start;
        if (corrupt_after_nak) begin
          corrupt_after_nak = 0;
          corrupt_next_data = 1;
        end
      end
      if (flit_byte(1) != 8'h00 || payload_of() != '0)
        tb_error($sformatf("%s control flit with sequence %0d or non-zero slots", name, flit_byte(1)
                 ));
    end
    if (kind == 1) log_flit(!last_was_replay, lm_width[flit_byte(1)] != 0);
  endfunction

  function automatic void log_flit(bit fresh, bit width_lm);
    flit_entry_t entry;
    if (!keep_log) return;
    entry.start = flit_start;
    entry.start_time = flit_start_time;
    entry.cycles = 4 * flit_repeat;
    entry.type_byte = flit_byte(0);
    entry.seq = flit_byte(1);
    entry.ack = flit_byte(2);
    entry.credits = flit[63:24];
    entry.fresh = fresh;
    entry.width_lm = width_lm;
    entry.mid_message = message_left > 0;
    flit_log.push_back(entry);
  endfunction

  // The scrambler is additive and the CRC affine, so the damage is a fixed XOR on three words.
  // The second field continues the first, so its change is the first one's carried over the
  // second half.
  function automatic void boost_credits(logic [31:0] word0, logic [31:0] word1);
    logic [2047:0] delta = '0;
    logic [2047:0] zero = '0;
    int byte_index = 3 + credit_boost_class;
    logic [7:0] old_value = byte_index < 4 ? word0[8*byte_index+:8] : word1[8*(byte_index-4)+:8];
    logic [7:0] change = old_value ^ 8'(old_value + 8'(credit_boost));
    logic [31:0] crc_change;
    logic [31:0] crc_high_change;
    delta[8*byte_index+:8] = change;
    crc_change = tb_crc32(delta, 0, 124, 0) ^ tb_crc32(zero, 0, 124, 0);
    crc_high_change = tb_crc32(zero, 128, 124, crc_change) ^ tb_crc32(zero, 128, 124, 0);
    for (int b = 0; b < 8; b++) begin
      if (change[b]) begin
        flip_t flip;
        flip.when = cycle;
        flip.lane = logical_to_physical[byte_index/4];
        flip.mask = 32'h1 << (8 * (byte_index % 4) + b);
        flip_queue.push_back(flip);
      end
    end
    for (int b = 0; b < 32; b++) begin
      if (crc_change[b]) begin
        flip_t flip;
        flip.when = cycle + 1;
        flip.lane = logical_to_physical[15];
        flip.mask = 32'h1 << b;
        flip_queue.push_back(flip);
      end
      if (crc_high_change[b]) begin
        flip_t flip;
        flip.when = cycle + 3;
        flip.lane = logical_to_physical[15];
        flip.mask = 32'h1 << b;
        flip_queue.push_back(flip);
      end
    end
    // The code is linear as well, so the parity changes by the parity of the change
    if (fec) begin
      logic [127:0] parity_change;
      delta[8*124+:32]  = crc_change;
      delta[8*252+:32]  = crc_high_change;
      tb_rs_parity(delta, parity_change);
      for (int b = 0; b < 16; b++)
        if (parity_change[8*b+:8] != 8'h00) flip_wire_byte(cycle, 1, PARITY_FIRST + b, parity_change[8*b+:8]);
    end
    tb_note($sformatf("%s credits of class %0d raised from %0d to %0d", name, credit_boost_class,
                      old_value, 8'(old_value + 8'(credit_boost))));
    credit_boost = 0;
  endfunction

  // A retrain cancels a pending change, so a replayed width LM no longer switches and every
  // flit after the retrain goes at the trained width
  function automatic void cancel_width_change();
    for (int s = 0; s < 256; s++) lm_width[s] = 0;
    width_change_pending = 0;
    switch_due = 0;
  endfunction

  function automatic void flit_cut(string reason);
    if (allow_cut) return;
    if (!cut_pending) begin
      cut_pending = 1;
      cut_cycle = cycle;
      cut_reason = reason;
    end
  endfunction

  // Slip candidate: a data flit sent whole, zero at wire byte 64 and not at wire byte 128
  function automatic void choose_slip();
    if (slip_flits <= 0 || width != 16 || flit[1:0] != 2'd1 || flit_corrupted || flit_dropped ||
        delay_on)
      return;
    if (flit_byte(64) == 8'h00 && flit_byte(128) != 8'h00) begin
      slip_start = longint'(flit_start);
      slip_type  = flit_byte(0);
    end
  endfunction

  // The delay line replaces each word on the wire by the one sent delay_cycles earlier
  function automatic void run_delay_line(logic [31:0] word[16], bit word_valid[16], bit idle);
    logic [511:0] now = '0;
    logic [511:0] out;
    bit whole = width == 16;
    for (int l = 0; l < 16; l++) begin
      whole &= word_valid[l];
      now[32*l+:32] = word[l];
    end
    if (!whole) begin
      bit pending = 0;
      foreach (delay_line[d]) pending |= delay_line[d] != '0;
      if (pending) tb_error($sformatf("%s delayed flits lost when the lanes left data mode", name));
      delay_on = 0;
      delay_line.delete();
      return;
    end
    if (idle && idle_cycles >= delay_cycles + delay_idle_min) begin
      delay_on = 0;
      delay_line.delete();
      delay_cycles = 0;
      return;
    end
    delay_line.push_back(now);
    out = delay_line.pop_front();
    for (int l = 0; l < 16; l++) begin
      if (out[32*l+:32] != now[32*l+:32]) begin
        flip_t flip;
        flip.when = cycle;
        flip.lane = logical_to_physical[l];
        flip.mask = out[32*l+:32] ^ now[32*l+:32];
        flip_queue.push_back(flip);
      end
    end
  endfunction

  function automatic void record_history(bit restart, bit reseed, int sync_width,
                                         logic [31:0] word[16], bit word_valid[16], int tx_beat);
    history_t entry;
    entry.stamp = cycle;
    entry.restart = restart;
    entry.reseed = reseed;
    entry.sync_width = sync_width;
    for (int l = 0; l < 16; l++) begin
      entry.valid[l] = word_valid[l];
      entry.word[l] = word_valid[l] ? word[l] : 32'h0;
      entry.physical[l] = logical_to_physical[l];
      entry.eidle[l] = tx_ack[2*logical_to_physical[l]+:2] != 2'd0;
    end
    entry.tx_beat = tx_beat;
    history[cycle%HISTORY] = entry;
  endfunction

  function automatic bit window_crc_good(logic [2047:0] window);
    logic [31:0] crc_low = tb_crc32(window, 0, 124, 0);
    logic [31:0] crc_high = tb_crc32(window, 128, 124, crc_low);
    return window[8*124+:32] == crc_low && window[8*252+:32] == crc_high;
  endfunction

  // Sums of the logged windows whose last word left the transmitter in cycles first to last
  function automatic void window_sums(longint unsigned first, longint unsigned last,
                                      output int unsigned windows, output int unsigned crc_errors,
                                      output int unsigned symbols, output int unsigned uncorrected);
    windows = 0;
    crc_errors = 0;
    symbols = 0;
    uncorrected = 0;
    foreach (window_end[k]) begin
      if (window_end[k] < first || window_end[k] > last) continue;
      windows++;
      crc_errors += window_crc_error[k];
      symbols += window_symbols[k];
      uncorrected += window_uncorrectable[k];
    end
  endfunction

  // Number of logged windows, in order from the first that ends in cycle first or later, whose
  // sums reach exactly the given counts, or -1 if no prefix up to cycle last does
  function automatic int window_prefix(longint unsigned first, longint unsigned last,
                                       int unsigned crc_errors, int unsigned symbols,
                                       int unsigned uncorrected);
    int unsigned crc_sum = 0;
    int unsigned symbol_sum = 0;
    int unsigned uncorrected_sum = 0;
    int taken = 0;
    if (crc_errors == 0 && symbols == 0 && uncorrected == 0) return 0;
    foreach (window_end[k]) begin
      if (window_end[k] < first) continue;
      if (window_end[k] > last) break;
      taken++;
      crc_sum += window_crc_error[k];
      symbol_sum += window_symbols[k];
      uncorrected_sum += window_uncorrectable[k];
      if (crc_sum == crc_errors && symbol_sum == symbols && uncorrected_sum == uncorrected)
        return taken;
    end
    return -1;
  endfunction

  function automatic void rx_window_done();
    logic [7:0] kind;
    logic [7:0] seq;
    bit good;
    if (fec && !rx_fec_decode()) return;
    kind = {6'b0, rx_window[1:0]};
    seq  = rx_window[15:8];
    good = !rx_window_unknown && !rx_window_uncorrectable && window_crc_good(rx_window);
    rx_windows++;
    if (log_windows) begin
      window_end.push_back(rx_stamp);
      window_symbols.push_back(rx_window_symbols);
      window_uncorrectable.push_back(fec && (rx_window_unknown || rx_window_uncorrectable));
      window_crc_error.push_back(!good);
    end
    if (rx_window_tx == 2) rx_late_windows++;
    if (rx_window_tx < 0) rx_false_windows++;
    if (rx_window_unknown) rx_garbled_windows++;
    // Only the flits the receiver judges, outside a discard, count towards its
    // retrain, and a good one ends the run
    if (!good) begin
      bit judged = !rx_discarding;
      rx_crc_errors++;
      if (!rx_run_requested) rx_crc_counted++;
      if (judged && rx_error_run == 7) rx_run_requested = 1;
      if (judged) begin
        if (corrupt_burst > 0) corrupt_burst--;
        rx_error_run++;
        if (rx_error_run == 8) rx_retrain_requests++;
      end
      if (rx_error_run > 8 || (rx_error_run == 8 && !judged)) rx_crc_after_request++;
      rx_discarding = 1;
      rx_zero_beats = 0;
      if (trace)
        tb_note($sformatf("%s far receiver: CRC error in a window of type %h from tx beat %0d",
                          name, rx_window[7:0], rx_window_tx));
      return;
    end
    if (!rx_discarding) rx_error_run = 0;
    if (kind == 3) begin
      naks_delivered++;
      if (rx_discarding) naks_into_discard++;
    end
    if (kind == 1 && !rx_discarding && seq == rx_expected) begin
      rx_expected++;
      rx_accepted++;
      if (lm_width[seq] != 0) rx_width = lm_width[seq];
    end
  endfunction

  // Corrects the window as the receiver does and leaves it with its parity bytes zero. A window
  // whose type byte is zero once decoded is dropped without a count, and 0 is returned.
  function automatic bit rx_fec_decode();
    logic [2047:0] fixed;
    int bad_codewords;
    int corrected;
    rx_window_uncorrectable = 0;
    rx_window_symbols = 0;
    if (rx_window_unknown) begin
      rx_fec_uncorrected++;
      if (!rx_run_requested) rx_fec_uncorrected_counted++;
      return 1;
    end
    corrected = tb_rs_decode(rx_window, fixed, bad_codewords);
    if (corrected < 0) begin
      rx_window_uncorrectable = 1;
      rx_fec_uncorrected++;
      if (!rx_run_requested) rx_fec_uncorrected_counted++;
    end else begin
      rx_fec_corrected += corrected;
      rx_window_symbols = corrected;
      if (!rx_run_requested) rx_fec_corrected_counted += corrected;
      rx_window = fixed;
    end
    if (trace && corrected != 0)
      tb_note($sformatf("%s far receiver: window from tx beat %0d, %0d codewords corrected%s", name,
                        rx_window_tx, corrected < 0 ? 0 : corrected,
                        corrected < 0 ? $sformatf(", codewords %b uncorrectable", 8'(bad_codewords)) : ""));
    rx_window[8*PARITY_FIRST+:128] = '0;
    if (corrected >= 0 && rx_window[7:0] == 8'h00) begin
      rx_fec_dropped++;
      return 0;
    end
    return 1;
  endfunction

  // With FEC an idle beat starts a window also when bytes 1 to 7 hold two set bits or more
  function automatic bit rx_starts_window();
    if (rx_beat[7:0] != 8'h00) return 1;
    return fec && $countones(rx_beat[63:8]) >= 2;
  endfunction

  function automatic void rx_beat_done();
    bit zero_type = rx_beat[7:0] == 8'h00;
    // A flit whose first beat lands inside a window started elsewhere is lost to framing
    if (rx_in_window && rx_beat_tx == 0) rx_framing_losses++;
    if (!rx_in_window && (rx_starts_window() || rx_type_unknown)) begin
      rx_in_window = 1;
      rx_window_beats = 0;
      rx_window_unknown = 0;
      rx_window_uncorrectable = 0;
      rx_window_tx = rx_beat_tx;
    end
    if (zero_type) begin
      rx_zero_beats++;
      if (rx_zero_beats >= 4) rx_discarding = 0;
    end else rx_zero_beats = 0;
    if (rx_in_window) begin
      rx_window[512*rx_window_beats+:512] = rx_beat;
      rx_window_unknown |= rx_beat_unknown;
      rx_window_beats++;
      if (rx_window_beats == 4) begin
        rx_in_window = 0;
        rx_window_done();
      end
    end
  endfunction

  function automatic void aim_flip(longint unsigned when, int lane, logic [31:0] mask, bit marker,
                                   bit early = 0);
    flip_t flip;
    aimed_flip_t entry;
    flip.when = when;
    flip.lane = lane;
    flip.mask = mask;
    flip_queue.push_back(flip);
    entry.when = when;
    entry.lane = lane;
    entry.marker = marker;
    entry.early = early;
    entry.width_index = early ? pre_width : phase_width;
    aimed.push_back(entry);
  endfunction

  function automatic void aim_phase_flip(longint unsigned when, int phase);
    aim_flip(when, logical_to_physical[0], 32'h1 << ($urandom % 8), 0);
    phase_flips_made[phase_width]++;
    phase_aimed = 1;
    tb_note($sformatf("%s type byte flip on lane 0, %0d cycles after the switch to x%0d (phase %0d)",
                      name, when - phase_sync, 16 >> phase_width, phase));
  endfunction

  // The width LM flits of each new width take their flips in turn in the idle run in front of
  // the switch and after it
  function automatic void open_pre_window();
    int target = width_index(lm_width[switch_lm_seq]);
    phase_turns[target]++;
    post_wanted = phase_turns[target] % 2 == 0;
    if (post_wanted) return;
    pre_open = 1;
    pre_count = 0;
    pre_target = 1 + int'($urandom % (12 * 16 / wire_width));
    pre_width = target;
  endfunction

  // A directed flip counts once the far receiver got the damaged word
  function automatic void check_aimed(longint unsigned stamp, logic [31:0] damage[18]);
    for (int k = aimed.size() - 1; k >= 0; k--) begin
      if (aimed[k].when > stamp) continue;
      if (aimed[k].when == stamp && damage[aimed[k].lane] != 32'h0) begin
        if (aimed[k].marker) marker_flips_landed++;
        else if (rx_on && aimed[k].early) pre_flips_landed[aimed[k].width_index]++;
        else if (rx_on) phase_flips_landed[aimed[k].width_index]++;
      end
      aimed.delete(k);
    end
  endfunction

  // One cycle at the far receiver. Lanes under the receiver's width that carry no data here
  // give words we cannot know, and a window holding one counts as a CRC error.
  function automatic void rx_frame(longint unsigned stamp);
    history_t entry = history[stamp%HISTORY];
    int repeat_count;
    logic [31:0] damage[18];
    if (entry.stamp != stamp) return;
    rx_stamp = stamp;
    for (int p = 0; p < LANES; p++) begin
      longint unsigned key = stamp * LANES + p;
      damage[p] = '0;
      if (rx_damage.exists(key)) begin
        damage[p] = rx_damage[key];
        rx_damage.delete(key);
      end
    end
    if (aimed.size() > 0) check_aimed(stamp, damage);
    if (entry.restart) begin
      rx_on = 1;
      rx_width = entry.sync_width;
      rx_phase = 0;
      rx_count = 0;
      rx_in_window = 0;
      rx_discarding = 0;
      rx_zero_beats = 0;
      rx_error_run = 0;
      rx_run_requested = 0;
      return;
    end
    if (!rx_on) return;
    if (entry.reseed) begin
      rx_phase = 0;
      rx_count = 0;
      return;
    end
    // The receiver leaves data mode only once every lane of its width carries a zero word as it
    // arrives (with FEC on, one bit off zero will do). Damage meant for a flit that a retrain
    // cut lands on those zero words, and a word it leaves two bits off zero or more keeps the
    // receiver in data mode, where it descrambles a beat we cannot know.
    if (!entry.valid[0]) begin
      bit plain = 1;
      bit eidle = 0;
      for (int l = 0; l < rx_width; l++) begin
        logic [31:0] word = entry.valid[l] ? 32'hFFFF_FFFF : damage[entry.physical[l]];
        if (fec ? $countones(word) > 1 : word != 32'h0) plain = 0;
        eidle |= entry.eidle[l];
      end
      if (plain || eidle) begin
        rx_on = 0;
        rx_in_window = 0;
        return;
      end
      beats_after_exit++;
    end
    // The phase is the count of words since the last SYNC, also across a width change
    repeat_count = 16 / rx_width;
    rx_phase = int'(rx_count % longint'(repeat_count));
    rx_count++;
    if (rx_phase == 0) begin
      rx_beat = '0;
      rx_beat_unknown = 0;
      rx_type_unknown = !entry.valid[0];
      rx_beat_tx = entry.tx_beat;
    end
    for (int l = 0; l < rx_width; l++) begin
      int position = l * repeat_count + rx_phase;
      rx_beat[32*position+:32] = entry.word[l] ^ damage[entry.physical[l]];
      if (!entry.valid[l]) rx_beat_unknown = 1;
    end
    if (rx_phase == repeat_count - 1) rx_beat_done();
  endfunction

  function automatic void restart_tracking();
    next_seq = 8'd0;
    last_data_seq = 8'hFF;
    message_left = 0;
    width_change_pending = 0;
    for (int s = 0; s < 256; s++) sent_valid[s] = 0;
    rx_expected = 8'd0;
    reinit_pending = 0;
  endfunction

  always @(posedge lclk) begin
    logic [31:0] word[16];
    bit word_valid[16];
    int synced;
    bit lane_zero_synced;
    bit reseed;
    bit reseed_blocked;
    int reseed_lanes;
    int repeat_count;
    int tx_beat;

    for (int l = 0; l < 16; l++) word_valid[l] = 0;
    synced = 0;
    tx_beat = -1;
    lane_zero_synced = 0;

    // SYNC on the lanes of a new width while they are in data mode, the others falling to zero,
    // reseeds them (a width switch); a scrambled word matching it on every lane is not expected
    reseed = 0;
    reseed_blocked = 0;
    reseed_lanes = 0;
    for (int p = 0; p < LANES; p++) begin
      if (lane_mapped[p] && tx_ack[2*p+:2] == 2'd0 && tx_data[32*p+:32] == SYNC_WORD) reseed_lanes++;
      if (lane_data[p] && tx_ack[2*p+:2] == 2'd0) begin
        if (tx_data[32*p+:32] == SYNC_WORD) begin
          if (lane_logical[p] == 0) reseed = 1;
        end else if (tx_data[32*p+:32] != 32'h0) reseed_blocked = 1;
      end
    end
    if (reseed && reseed_blocked) begin
      string words;
      words = "";
      for (int p = 0; p < LANES; p++)
        if (lane_data[p] && tx_ack[2*p+:2] == 2'd0)
          words = {words, $sformatf(" %0d:%h", lane_logical[p], tx_data[32*p+:32])};
      tb_error($sformatf(
               "%s SYNC on logical lane 0 at a width switch, but not every lane carries SYNC or zero (logical:word%s)",
               name, words));
    end
    reseed &= !reseed_blocked;
    if (reseed) begin
      wire_width = reseed_lanes >= 16 ? 16 : reseed_lanes >= 8 ? 8 : 4;
      switch_due = 0;
    end
    if (reseed && trace)
      tb_note($sformatf("%s SYNC in data mode on %0d lanes, wire at x%0d", name, reseed_lanes,
                        wire_width));

    // Width switch flips
    if (reseed && pre_open) begin
      pre_missed[pre_width]++;
      pre_open = 0;
    end
    if (reseed && phase_flip) begin
      if (phase_open && !phase_aimed) phase_missed[phase_width]++;
      phase_open = 1;
      phase_aimed = !post_wanted;
      post_wanted = 0;
      phase_sync = cycle;
      phase_width = width_index(wire_width);
      phase_target = wire_width == 16 ? 0 : 1 + int'($urandom % (16 / wire_width - 1));
      phase_held = -1;
      phase_idle = 0;
      phase_switches[phase_width]++;
    end

    // Lane words
    for (int p = 0; p < LANES; p++) begin
      logic [31:0] raw;
      raw = tx_data[32*p+:32];

      // LTEST words follow the scrambler keystream seeded with the physical lane
      if (lane_ltest[p]) begin
        logic [31:0] expected_word;
        logic [22:0] state;
        state = ltest_state[p];
        expected_word = scramble_word(32'h0, state);
        ltest_state[p] = state;
        if (raw == expected_word) ltest_words[p]++;
        else begin
          if (trace)
            tb_note($sformatf(
                    "%s lane %0d LTEST pattern ends after %0d words at %h, model %h",
                    name,
                    p,
                    ltest_words[p],
                    raw,
                    expected_word
                    ));
          if (ltest_words[p] >= 16) ltest_blocks_good++;
          lane_ltest[p] = 0;
        end
      end
      if (raw == {16'h7E57, 11'b0, 5'(p)} && tx_ack[2*p+:2] == 2'd0) begin
        lane_ltest[p]  = 1;
        ltest_words[p] = 0;
        ltest_state[p] = SEED_BASE ^ 23'(p);
      end

      // A transmitter entering STANDBY sends unscrambled zero words until its
      // lanes reach P1, and leaves data mode with them (Lane words, Power states)
      if (tx_ack[2*p+:2] != 2'd0 || (lane_data[p] && raw == 32'h0)) begin
        lane_data[p] = 0;
        // A lane left out of the map never reaches SYNC. It rests in P1 once
        // the link is up, and its next ALIGN belongs to a new training.
        if (tx_ack[2*p+:2] != 2'd0) lane_aligning[p] = 0;
      end else if (raw == {ALIGN_TAG, 11'b0, 5'(p)}) begin
        if (lane_data[p] || lane_mapped[p] || !lane_aligning[p]) begin
          aligns++;
          if (trace && p == 0) tb_note($sformatf("%s ALIGN on lane 0", name));
        end
        if (p == 0 && !lane_aligning[p]) begin
          trainings++;
          cancel_width_change();
        end
        if (cut_pending) begin
          cut_pending = 0;
          flits_cut++;
        end
        lane_aligning[p] = 1;
        lane_data[p] = 0;
        lane_mapped[p] = 0;
        markers_seen[p] = 0;
        if (reinit_pending) restart_tracking();
      end else if (!lane_data[p]) begin
        if (raw[31:16] == MARKER_TAG && raw[4:0] < 5'd16) begin
          if (trace && !lane_mapped[p])
            tb_note($sformatf("%s MARKER on lane %0d for logical %0d", name, p, raw[4:0]));
          lane_logical[p] = int'(raw[4:0]);
          lane_mapped[p] = 1;
          logical_to_physical[raw[4:0]] = p;
          markers_seen[p]++;
          if (raw[4:0] == 5'd0) begin
            if (marker_start < 0) begin
              marker_start = longint'(cycle);
              marker_count = 0;
            end
            marker_count++;
          end
          if (marker_flip && int'(raw[4:0]) == marker_lane && markers_seen[p] == marker_index) begin
            aim_flip(cycle, p, 32'h100 << ($urandom % 8), 1);
            marker_flips_made++;
            marker_flip_cycle = cycle;
            marker_flip = 0;
            tb_note($sformatf("%s count flip in MARKER %0d on logical lane %0d (physical %0d), count %h",
                              name, marker_index, marker_lane, p, raw[15:8]));
          end
        end else if (raw == SYNC_WORD && lane_mapped[p]) begin
          lane_data[p] = 1;
          lane_aligning[p] = 0;
          lane_scrambler[p] = SEED_BASE ^ 23'(lane_logical[p]);
          synced++;
          if (lane_logical[p] == 0) begin
            lane_zero_synced = 1;
            if (marker_start >= 0) begin
              marker_run = int'(longint'(cycle) - marker_start);
              marker_words = marker_count;
              marker_sync_cycle = cycle;
              marker_start = -1;
            end
          end
          syncs++;
        end
      end else if (reseed && raw == SYNC_WORD) begin
        lane_scrambler[p] = SEED_BASE ^ 23'(lane_logical[p]);
        syncs++;
      end else begin
        logic [22:0] state;
        state = lane_scrambler[p];
        word[lane_logical[p]] = scramble_word(raw, state);
        word_valid[lane_logical[p]] = 1;
        lane_scrambler[p] = state;
      end
    end

    // A SYNC on logical lane 0 starts data at the width of the lanes synced with it
    if (synced > 0 && trace) tb_note($sformatf("%s SYNC on %0d lanes", name, synced));
    if (lane_zero_synced) dump_left = dump_cycles;
    if (dump_left > 0) begin
      dump_left--;
      tb_note($sformatf(
              "%s raw %h %h %h %h clear %h %h %h %h",
              name,
              tx_data[31:0],
              tx_data[63:32],
              tx_data[95:64],
              tx_data[127:96],
              word[0],
              word[1],
              word[2],
              word[3]
              ));
    end
    // A retrain or wake starts every flit, replays included, at the trained width
    if (lane_zero_synced && cut_pending) begin
      tb_error($sformatf("%s %s at cycle %0d, and the lanes restarted without a retrain", name,
                         cut_reason, cut_cycle));
      cut_pending = 0;
    end
    if (lane_zero_synced) begin
      switch_due = 0;
      width = synced >= 16 ? 16 : synced >= 8 ? 8 : 4;
      link_width = width;
      wire_width = width;
      for (int s = 0; s < 256; s++) seq_width[s] = width;
      in_flit = 0;
      idle_cycles = 0;
    end

    // Beats and flits, each flit at the width its sequence number gives
    if (word_valid[0] && !in_flit) width = word[0][7:0] != 8'h00 ? width_of_flit(word[0]) : wire_width;
    repeat_count = 16 / width;
    if (word_valid[0]) begin
      bit all_valid;
      all_valid = 1;
      for (int l = 0; l < width; l++) all_valid &= word_valid[l];
      if (!all_valid) begin
        if (in_flit) flit_cut($sformatf("a lane left data mode inside a flit at x%0d", width));
        else if (word[0][7:0] != 8'h00)
          flit_cut($sformatf(
                   "flit type %h seq %0d due at x%0d, but not all its lanes are in data mode",
                   word[0][7:0],
                   word[0][15:8],
                   width
                   ));
        in_flit = 0;
      end else begin
        if (!in_flit) begin
          if (word[0][7:0] != 8'h00) begin
            if (cut_pending) begin
              tb_error($sformatf("%s %s at cycle %0d, and data resumed without a retrain", name,
                                 cut_reason, cut_cycle));
              cut_pending = 0;
            end
            in_flit = 1;
            flit_cycle = 0;
            flit = '0;
            flit_start = cycle;
            flit_start_time = $realtime;
            flit_repeat = repeat_count;
            if (credit_boost != 0 && repeat_count == 1) boost_credits(word[0], word[1]);
            choose_damage(word[0]);
            idle_cycles = 0;
          end else begin
            if (inject_duplicate && repeat_count == 1) begin
              // Idle beats are zero before scrambling, so XOR-ing the flit into them sends it
              for (int b = 0; b < 4; b++)
                for (int l = 0; l < 16; l++)
                  if (last_data_flit[8*(64*b+4*l)+:32] != 32'h0) begin
                    flip_t flip;
                    flip.when = cycle + longint'(b);
                    flip.lane = logical_to_physical[l];
                    flip.mask = last_data_flit[8*(64*b+4*l)+:32];
                    flip_queue.push_back(flip);
                  end
              inject_duplicate = 0;
              duplicate_cycle = cycle;
              tb_note($sformatf("%s data flit %0d sent again in idle beats", name, last_data_flit[15:8]));
            end
            idle_cycles++;
            if (false_start_gap > 0 && repeat_count == 1 && idle_cycles == 12) begin
              flip_t flip;
              flip.when = cycle - 64'd8;
              flip.lane = logical_to_physical[0];
              flip.mask = 32'h0000_0001;
              flip_queue.push_back(flip);
              false_starts_made++;
              false_start_gap--;
              directed_corruptions++;
            end
            for (int l = 1; l < width; l++) begin
              if (word[l] != 32'h0) begin
                tb_error($sformatf("%s idle beat with word %h on logical lane %0d", name, word[l], l
                         ));
                break;
              end
            end
          end
        end
        if (in_flit) begin
          int beat;
          int phase;
          beat  = flit_cycle / repeat_count;
          phase = flit_cycle % repeat_count;
          busy_cycles++;
          for (int l = 0; l < width; l++) flit[8*(64*beat+4*(l*repeat_count+phase))+:32] = word[l];
          if (flit_dropped) begin
            for (int l = 0; l < width; l++) begin
              flip_t flip;
              flip.when = cycle;
              flip.lane = logical_to_physical[l];
              flip.mask = word[l];
              flip_queue.push_back(flip);
            end
          end

          tx_beat = beat;
          flit_cycle++;
          if (flit_cycle == 4 * repeat_count) begin
            in_flit = 0;
            flit_done();
            choose_slip();
            if (phase_flip && switch_due && flit[1:0] == 2'd1 && flit[15:8] == switch_lm_seq)
              open_pre_window();
          end
        end
      end
    end else if (in_flit) begin
      flit_cut($sformatf("logical lane 0 left data mode inside a flit at x%0d", width));
      in_flit = 0;
    end

    // Before the switch
    if (lane_zero_synced || !phase_flip) pre_open = 0;
    if (pre_open && word_valid[0] && !reseed && tx_beat <= 0) begin
      if (tx_beat == 0) begin
        pre_missed[pre_width]++;
        pre_open = 0;
      end else begin
        pre_count++;
        if (pre_count == pre_target) begin
          aim_flip(cycle, logical_to_physical[0], 32'h1 << ($urandom % 8), 0, 1);
          pre_flips_made[pre_width]++;
          pre_open = 0;
          tb_note($sformatf("%s type byte flip on lane 0, %0d cycles after the LM flit for x%0d",
                            name, pre_count, 16 >> pre_width));
        end
      end
    end

    // After the switch, until the first flit, or a retrain or wake
    if (lane_zero_synced) phase_open = 0;
    if (phase_open && word_valid[0]) begin
      if (tx_beat >= 0) begin
        if (!phase_aimed) phase_missed[phase_width]++;
        if (phase_idle > phase_idle_max[phase_width]) phase_idle_max[phase_width] = phase_idle;
        phase_open = 0;
      end else begin
        // Assigned, not initialised, because a declaration in this always block is static and
        // its initialiser runs once
        int phase;
        phase = int'((cycle - phase_sync - 1) % longint'(1 << phase_width));
        phase_idle++;
        if (!phase_aimed && phase_width != 0 && phase == phase_target) aim_phase_flip(cycle, phase);
        else if (!phase_aimed && phase_width == 0) begin
          if (phase_held < 0) phase_held = longint'(cycle);
          else if (longint'(cycle) - phase_held == 3) aim_phase_flip(phase_held, 0);
        end
      end
    end

    if (lane_zero_data && !word_valid[0] && !reseed) begin
      data_exits++;
      data_exit_cycle = cycle;
    end
    lane_zero_data = word_valid[0];

    if (delay_on) run_delay_line(word, word_valid, tx_beat < 0 && !in_flit);
    record_history(lane_zero_synced, reseed, lane_zero_synced ? width : wire_width, word,
                   word_valid, tx_beat);

    cycle <= cycle + 1;
  end

endmodule
