// Raw flit source, four 512-bit beats per flit

module tb_flit_src (
    input  logic         lclk,
    output logic [511:0] data,
    output logic         valid,
    input  logic         ready
);

  import tb_pkg::*;

  bit enable = 1;
  int valid_gap_pct = 0;
  int zero_byte_pct = 0;
  int pause_after_beat = -1;
  int pause_cycles = 0;

  int unsigned flits_queued = 0;
  int unsigned beats_sent = 0;

  logic [511:0] beat_queue[$];
  int pause_left = 0;

  task automatic flit_send(input int count);
    for (int f = 0; f < count; f++) begin
      for (int b = 0; b < 4; b++) begin
        logic [511:0] beat = random_beat();
        // Kept as a loop because Verilator inlines flit_send at every call, and
        // unrolled this loop made up about a third of the testbench's C++
        if (zero_byte_pct > 0) begin
          /*verilator unroll_disable*/
          for (int k = 0; k < 64; k++) if (chance(zero_byte_pct)) beat[8*k+:8] = 8'h00;
        end
        beat_queue.push_back(beat);
      end
      flits_queued++;
    end
  endtask

  function automatic void reset();
    beat_queue.delete();
    valid = 1'b0;
  endfunction

  function automatic bit idle();
    return beat_queue.size() == 0 && !valid;
  endfunction

  initial begin
    valid = 1'b0;
    data  = '0;
  end

  initial begin
    forever begin
      bit done;
      @(posedge lclk);
      done = valid && ready === 1'b1;
      if (done) begin
        beats_sent++;
        if (beats_sent == pause_after_beat) pause_left = pause_cycles;
      end
      #0.2;
      if (done) void'(beat_queue.pop_front());
      if (!valid || done) begin
        if (pause_left > 0) begin
          pause_left--;
          valid = 1'b0;
        end else if (enable && beat_queue.size() > 0 && !chance(valid_gap_pct)) begin
          data  = beat_queue[0];
          valid = 1'b1;
        end else valid = 1'b0;
      end
    end
  end

endmodule
