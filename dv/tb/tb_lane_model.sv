// One direction of the 18-lane channel: delay, skew, reversal, bit errors, dead lane

module tb_lane_model (
    input  logic         lclk,
    input  logic [575:0] tx_data,
    input  logic [ 35:0] tx_ack,
    input  logic [ 35:0] rx_ack,
    output logic [575:0] rx_data,
    output logic [ 17:0] rx_eidle
);

  import tb_pkg::*;

  localparam int LANES = 18;
  localparam int DEPTH = 128;
  localparam int HISTORY = 128;
  localparam int REPLAY_GAP = 6;

  // Settings, written by tb_top before reset ends
  int delay = 14;
  int skew[LANES];
  bit reversed = 0;
  int fail_lane = -1;
  longint fail_cycle = 0;
  bit fail_garbage = 0;
  longint dead_from[LANES];
  real ber = 0.0;

  // Counters for the tests
  longint unsigned cycle = 0;
  int unsigned words_flipped = 0;
  longint unsigned bits_flipped = 0;

  // Random bit errors: position of the next one in the stream of 32 * LANES bits per cycle
  longint unsigned next_error = 0;
  bit error_drawn = 0;

  logic [31:0] line_word[LANES][DEPTH];
  bit line_active[LANES][DEPTH];
  logic [31:0] flips[longint unsigned];

  // Hold of whole flits at x16, set by a test. While hold is set, flit beats are kept back and
  // idle beats go out in their place. Once it is cleared, the kept beats go out back to back
  // ahead of newer ones, and idle beats are left out until the queue is empty again.
  typedef struct {
    logic [511:0] words;
    int beat;
    bit data_start;
  } held_beat_t;
  bit hold = 0;
  bit holding = 0;
  held_beat_t held[$];
  int idle_out = 0;
  int unsigned holds_made = 0;
  int unsigned beats_held = 0;
  int unsigned most_held = 0;
  logic [7:0] last_held_ack = 8'hFF;

  // The monitor sees the transmit lanes before any damage and chooses the flits to corrupt
  tb_lane_mon mon (
      .lclk(lclk),
      .tx_data(tx_data),
      .tx_ack(tx_ack)
  );

  initial begin
    for (int l = 0; l < LANES; l++) begin
      skew[l] = 0;
      dead_from[l] = -1;
      for (int d = 0; d < DEPTH; d++) begin
        line_word[l][d]   = '0;
        line_active[l][d] = 0;
      end
    end
    rx_data  = '0;
    rx_eidle = '1;
  end

  function automatic void flips_add(longint unsigned when, int lane, logic [31:0] mask);
    longint unsigned key = when * LANES + lane;
    if (!flips.exists(key)) flips[key] = '0;
    flips[key] ^= mask;
  endfunction

  // Flip bits of the word that physical lane p sends in cycle `when`; stamps come from `cycle`
  function automatic void inject(longint unsigned when, int lane, logic [31:0] mask);
    flips_add(when, lane, mask);
    words_flipped++;
  endfunction

  // Runs one cycle behind the monitor, on the clear words it recorded for `stamp`, and turns
  // each word on the wire into the one that goes out in its place by flipping the difference
  function automatic void run_hold(longint unsigned stamp);
    int index = int'(stamp % HISTORY);
    logic [511:0] now = '0;
    logic [511:0] out = '0;
    bit whole = 1;
    int beat;
    if (!hold && !holding) return;
    if (mon.history[index].stamp != stamp) begin
      if (holding) tb_error($sformatf("%s hold: no monitor record of cycle %0d", mon.name, stamp));
      return;
    end
    for (int l = 0; l < 16; l++) begin
      whole &= mon.history[index].valid[l];
      now[32*l+:32] = mon.history[index].word[l];
    end
    beat = mon.history[index].tx_beat;
    if (!whole) begin
      if (held.size() > 0)
        tb_error($sformatf("%s %0d held beats lost when the lanes left data mode at x16", mon.name,
                           held.size()));
      held.delete();
      holding = 0;
      return;
    end

    // A hold starts between flits
    if (!holding) begin
      if (beat > 0) return;
      holding  = 1;
      idle_out = 0;
      holds_made++;
    end

    if (beat >= 0) begin
      held_beat_t entry;
      entry.words = now;
      entry.beat = beat;
      entry.data_start = beat == 0 && now[1:0] == 2'd1;
      held.push_back(entry);
      if (hold) beats_held++;
      if (beat == 0) last_held_ack = now[23:16];
      if (held.size() > most_held) most_held = held.size();
    end

    // A data flit still gets its idle beats in front, in case it starts a replay
    if (!hold && held.size() > 0 && !(held[0].data_start && idle_out < REPLAY_GAP)) begin
      out = held[0].words;
      void'(held.pop_front());
      idle_out = 0;
    end else idle_out++;
    if (!hold && held.size() == 0) holding = 0;

    for (int l = 0; l < 16; l++)
      if (out[32*l+:32] != now[32*l+:32])
        inject(stamp, mon.history[index].physical[l], out[32*l+:32] ^ now[32*l+:32]);
  endfunction

  // Gap to the next error, geometric for independent errors at the rate
  function automatic longint unsigned error_gap();
    real draw = (real'($urandom) + 1.0) / 4294967296.0;
    if (ber >= 1.0) return 0;
    return longint'($floor($ln(draw) / $ln(1.0 - ber)));
  endfunction

  // Bit errors of this cycle on every lane, active or not, go in with the other damage
  function automatic void random_errors();
    longint unsigned cycle_end = (cycle + 1) * LANES * 32;
    if (ber <= 0.0) begin
      error_drawn = 0;
      return;
    end
    if (!error_drawn) begin
      next_error = cycle * LANES * 32 + error_gap();
      error_drawn = 1;
    end
    while (next_error < cycle_end) begin
      longint unsigned bit_index = next_error - cycle * LANES * 32;
      flips_add(cycle, int'(bit_index / 32), 32'h1 << (bit_index % 32));
      bits_flipped++;
      next_error += 1 + error_gap();
    end
  endfunction

  always @(posedge lclk) begin
    int slot;
    random_errors();
    if (cycle > 0) run_hold(cycle - 1);
    while (mon.flip_queue.size() > 0) begin
      inject(mon.flip_queue[0].when, mon.flip_queue[0].lane, mon.flip_queue[0].mask);
      void'(mon.flip_queue.pop_front());
    end

    slot = int'(cycle % DEPTH);
    for (int p = 0; p < LANES; p++) begin
      bit active;
      active = tx_ack[2*p+:2] == 2'd0;
      line_word[p][slot]   <= active ? tx_data[32*p+:32] : 32'h0;
      line_active[p][slot] <= active;
    end

    for (int p = 0; p < LANES; p++) begin
      longint stamp;
      int read_slot;
      int receiver;
      logic [31:0] word;
      bit active;
      stamp = longint'(cycle) - delay - skew[p];
      receiver = reversed ? LANES - 1 - p : p;
      if (stamp < 0) begin
        word   = '0;
        active = 0;
      end else begin
        read_slot = int'(stamp % DEPTH);
        word = line_word[p][read_slot];
        active = line_active[p][read_slot];
        if (flips.exists(longint'(stamp) * LANES + p)) begin
          word = word ^ flips[longint'(stamp)*LANES+p];
          flips.delete(longint'(stamp) * LANES + p);
        end
        if (p == fail_lane && stamp >= fail_cycle) word = fail_garbage ? $urandom : 32'h0;
        if (dead_from[p] >= 0 && stamp >= dead_from[p]) word = $urandom;
        if (word != line_word[p][read_slot])
          mon.rx_damage[longint'(stamp)*LANES+p] = word ^ line_word[p][read_slot];
      end
      if (rx_ack[2*receiver+:2] >= 2'd2) word = '0;
      rx_data[32*receiver+:32] <= word;
      rx_eidle[receiver] <= !active;
    end

    // The far receiver's framing runs once every lane has delivered the cycle, skew included
    if (longint'(cycle) >= delay + 6) mon.rx_frame(cycle - longint'(delay + 6));

    cycle <= cycle + 1;
  end

endmodule
