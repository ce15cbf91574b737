// Transmit lane monitor: rebuilds every lane word from the beats taken, the
// expected lane map and its own scrambler, and checks the training words

module tb_cd_lan_mon (
    input  logic         lclk,
    input  logic         rst_n,
    input  logic [575:0] phy_tx_data,
    input  logic         ready,
    input  logic         valid,
    input  logic [511:0] data,
    input  logic [  2:0] tx_mode,
    input  logic         tx_on,
    input  int           exp_map    [16],
    input  int           exp_lanes,
    output int           checks,
    output int           errors
);

  localparam logic [2:0] M_ALIGN = 3'd1;
  localparam logic [2:0] M_LTEST = 3'd2;
  localparam logic [2:0] M_MARKER = 3'd3;
  localparam logic [2:0] M_DATA = 3'd4;

  logic [511:0] beat_q[$];
  logic [2:0] mode_d;
  logic [2:0] mode_dd;
  logic tx_on_d;
  bit armed;
  int phase;
  int lanes;
  bit woken[16];
  logic [22:0] scr[16];
  logic [22:0] ltest_scr[18];
  int ltest_pos[18];

  // Bit-serial reference of the lane scrambler
  function automatic logic [31:0] keystream(input logic [22:0] state);
    logic [31:0] k;
    logic [22:0] s;
    s = state;
    for (int i = 0; i < 32; i++) begin
      k[i] = s[22] ^ s[17];
      s = {s[21:0], k[i]};
    end
    return k;
  endfunction

  function automatic logic [22:0] advance(input logic [22:0] state);
    logic [22:0] s;
    s = state;
    for (int i = 0; i < 32; i++) s = {s[21:0], s[22] ^ s[17]};
    return s;
  endfunction

  function automatic logic [31:0] lane_word(int p);
    return phy_tx_data[32*p+:32];
  endfunction

  task automatic fail(string what, int p, logic [31:0] got, logic [31:0] want);
    errors++;
    if (errors < 10)
      $display("ERROR %m: %s lane %0d got %08x expected %08x at %0t", what, p, got, want, $time);
  endtask

  always @(posedge lclk) begin
    if (!rst_n) begin
      armed = 1'b0;
      beat_q.delete();
      mode_d  <= '0;
      mode_dd <= '0;
      tx_on_d <= 1'b0;
    end else begin
      int ratio;
      int sync_lanes;
      bit sync_all;
      if (mode_d != M_DATA) lanes = exp_lanes;
      ratio = 16 / lanes;

      // Training words
      if (mode_d == M_ALIGN) begin
        for (int p = 0; p < 18; p++) begin
          checks++;
          if (lane_word(p) != {16'hA11C, 11'b0, p[4:0]})
            fail("ALIGN", p, lane_word(p), {16'hA11C, 11'b0, p[4:0]});
        end
      end
      if (mode_d == M_LTEST) begin
        for (int p = 0; p < 18; p++) begin
          if (lane_word(p) == {16'h7E57, 11'b0, p[4:0]}) begin
            ltest_pos[p] = 1;
            ltest_scr[p] = 23'h5A5A5A ^ 23'(p);
          end else if (ltest_pos[p] > 0 && ltest_pos[p] < 128) begin
            logic [31:0] want;
            want = keystream(ltest_scr[p]);
            ltest_scr[p] = advance(ltest_scr[p]);
            checks++;
            if (lane_word(p) != want) fail("LTEST", p, lane_word(p), want);
            ltest_pos[p]++;
          end
        end
      end else begin
        for (int p = 0; p < 18; p++) ltest_pos[p] = 0;
      end
      // MARKER words start one cycle into MARKER mode, once the new map has
      // reached the registered lane assignment, and the first word is zero on
      // every lane
      if (mode_d == M_MARKER && mode_dd != M_MARKER) begin
        for (int p = 0; p < 18; p++) begin
          checks++;
          if (lane_word(p) != 32'h0) fail("first MARKER cycle", p, lane_word(p), 32'h0);
        end
      end else if (mode_d == M_MARKER) begin
        for (int l = 0; l < exp_lanes; l++) begin
          checks++;
          if (lane_word(exp_map[l]) [31:16] != 16'hDE5C || lane_word(exp_map[l]) [7:0] != 8'(l))
            fail("MARKER", exp_map[l], lane_word(exp_map[l]), {16'hDE5C, 8'h00, 8'(l)});
        end
        for (int p = 0; p < 18; p++) begin
          bit used;
          used = 1'b0;
          for (int l = 0; l < exp_lanes; l++) if (exp_map[l] == p) used = 1'b1;
          if (!used) begin
            checks++;
            if (lane_word(p) != 32'h0) fail("unmapped MARKER lane", p, lane_word(p), 32'h0);
          end
        end
      end

      // Data words
      if (mode_d != M_DATA || !tx_on_d) begin
        armed = 1'b0;
        beat_q.delete();
      end else begin
        // SYNC on logical lanes 0 to n-1 starts data at xn, which is how a
        // width switch shows
        sync_lanes = 0;
        while (sync_lanes < exp_lanes && lane_word(exp_map[sync_lanes]) == 32'h3C5AA5C3)
          sync_lanes++;
        sync_all = sync_lanes == lanes || sync_lanes == 4 || sync_lanes == 8 || sync_lanes == 16;
        if (sync_all) begin
          lanes = sync_lanes;
          armed = 1'b1;
          phase = 0;
          for (int l = 0; l < 16; l++) begin
            scr[l]   = 23'h5A5A5A ^ 23'(l);
            woken[l] = 1'b0;
          end
          while (beat_q.size() > 1) void'(beat_q.pop_front());
        end else if (armed) begin
          if (beat_q.size() == 0) begin
            errors++;
            $display("ERROR %m: lane words with no beat taken at %0t", $time);
          end else begin
            for (int l = 0; l < lanes; l++) begin
              logic [31:0] want;
              want   = beat_q[0][32*(l*ratio+phase)+:32] ^ keystream(scr[l]);
              scr[l] = advance(scr[l]);
              checks++;
              if (lane_word(exp_map[l]) != want)
                fail("DATA", exp_map[l], lane_word(exp_map[l]), want);
            end
            // Lanes beyond the width send zero words, or SYNC and then
            // scrambled idle words once woken for a widening
            for (int p = 0; p < 18; p++) begin
              int logical;
              logical = -1;
              for (int l = 0; l < exp_lanes; l++) if (exp_map[l] == p) logical = l;
              if (logical >= 0 && logical < lanes) continue;
              checks++;
              if (logical >= 0 && lane_word(p) == 32'h3C5AA5C3) begin
                woken[logical] = 1'b1;
                scr[logical]   = 23'h5A5A5A ^ 23'(logical);
              end else if (logical >= 0 && woken[logical]) begin
                if (lane_word(p) != keystream(scr[logical]))
                  fail("woken lane", p, lane_word(p), keystream(scr[logical]));
                scr[logical] = advance(scr[logical]);
              end else if (lane_word(p) != 32'h0) begin
                fail("idle lane", p, lane_word(p), 32'h0);
              end
            end
            phase++;
            if (phase == ratio) begin
              phase = 0;
              void'(beat_q.pop_front());
            end
          end
        end
      end

      if (ready) beat_q.push_back(valid ? data : '0);
      mode_d  <= tx_mode;
      mode_dd <= mode_d;
      tx_on_d <= tx_on;
    end
  end

  initial begin
    checks = 0;
    errors = 0;
  end

endmodule
