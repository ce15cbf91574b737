// AXI4-Stream source

module tb_axis_src (
    input  logic         lclk,
    output logic [511:0] tdata,
    output logic [ 63:0] tkeep,
    output logic         tlast,
    output logic [  7:0] tid,
    output logic [  7:0] tdest,
    output logic [  7:0] tuser,
    output logic         tvalid,
    input  logic         tready
);

  import tb_pkg::*;

  // Knobs
  bit enable = 1;
  int valid_gap_pct = 0;
  int sparse_pct = 0;
  int zero_data_pct = 0;
  int pause_after_beat = -1;
  int pause_cycles = 0;
  // TVALID low for gap_min to gap_max cycles after every beat taken (off while gap_max is 0)
  int gap_min = 0;
  int gap_max = 0;

  // Cycle of each beat's first offer and of its handshake, kept while log_beats is set
  bit log_beats = 0;
  longint unsigned offered_cycle[$];
  longint unsigned taken_cycle[$];

  // Progress
  int unsigned beats_queued = 0;
  int unsigned beats_sent = 0;
  longint unsigned bytes_sent = 0;
  longint unsigned first_cycle = 0;
  longint unsigned last_cycle = 0;

  axis_beat_t beat_queue[$];
  longint unsigned cycle = 0;
  int pause_left = 0;

  function automatic logic [63:0] random_keep();
    logic [63:0] keep = {$urandom, $urandom};
    if (keep == '0) keep[0] = 1'b1;
    return keep;
  endfunction

  // Beats of one packet, in order
  function automatic void make_packet(input logic [7:0] id, input logic [7:0] dest,
                                      input logic [7:0] user, input int bytes,
                                      ref axis_beat_t beats[$]);
    int count = (bytes + 63) / 64;
    beats.delete();
    for (int n = 0; n < count; n++) begin
      axis_beat_t beat;
      int left = bytes - 64 * n;
      beat.data = random_beat();
      // Mostly zero data, so a damaged flit looks like idle beats
      if (chance(zero_data_pct)) beat.data = {504'h0, 8'($urandom)} << (8 * ($urandom % 64));
      beat.keep = left >= 64 ? '1 : (64'd1 << left) - 64'd1;
      if (chance(sparse_pct)) beat.keep = random_keep();
      beat.last = n == count - 1;
      beat.id   = id;
      beat.dest = dest;
      beat.user = user;
      beats.push_back(beat);
    end
  endfunction

  task automatic stream_send(input logic [7:0] id, input logic [7:0] dest, input logic [7:0] user,
                             input int bytes);
    axis_beat_t beats[$];
    make_packet(id, dest, user, bytes, beats);
    foreach (beats[n]) beat_queue.push_back(beats[n]);
    beats_queued += beats.size();
  endtask

  // One beat exactly as given
  function automatic void beat_send(input axis_beat_t beat);
    beat_queue.push_back(beat);
    beats_queued++;
  endfunction

  // Packets of several TIDs, beats mixed at random with per-TID order kept
  task automatic stream_send_mixed(input int streams, input int packets, input int max_bytes);
    axis_beat_t per_stream[int][$];
    int left;
    for (int s = 0; s < streams; s++) begin
      for (int p = 0; p < packets; p++) begin
        axis_beat_t beats[$];
        make_packet(8'(s * 37 + 5), 8'($urandom), 8'($urandom), 1 + $urandom % max_bytes, beats);
        foreach (beats[n]) per_stream[s].push_back(beats[n]);
      end
    end
    left = 0;
    for (int s = 0; s < streams; s++) left += per_stream[s].size();
    beats_queued += left;
    while (left > 0) begin
      int s = $urandom % streams;
      if (per_stream[s].size() == 0) continue;
      beat_queue.push_back(per_stream[s].pop_front());
      left--;
    end
  endtask

  function automatic void reset();
    beat_queue.delete();
    beats_queued = beats_sent;
    tvalid = 1'b0;
  endfunction

  function automatic bit idle();
    return beat_queue.size() == 0 && !tvalid;
  endfunction

  initial begin
    tvalid = 1'b0;
    {tdata, tkeep, tlast, tid, tdest, tuser} = '0;
  end

  initial begin
    forever begin
      bit done;
      @(posedge lclk);
      cycle++;
      done = tvalid && tready === 1'b1;
      if (done) begin
        if (beats_sent == 0) first_cycle = cycle;
        beats_sent++;
        bytes_sent += $countones(tkeep);
        last_cycle = cycle;
        if (log_beats) taken_cycle.push_back(cycle);
        if (beats_sent == pause_after_beat) pause_left = pause_cycles;
        else if (gap_max > 0) pause_left = gap_min + $urandom % (gap_max - gap_min + 1);
      end
      #0.2;
      if (done) void'(beat_queue.pop_front());
      if (!tvalid || done) begin
        if (pause_left > 0) begin
          pause_left--;
          tvalid = 1'b0;
        end else if (enable && beat_queue.size() > 0 && !chance(valid_gap_pct)) begin
          {tdata, tkeep, tlast, tid, tdest, tuser} = beat_queue[0];
          if (log_beats) offered_cycle.push_back(cycle + 1);
          tvalid = 1'b1;
        end else tvalid = 1'b0;
      end
    end
  end

endmodule
