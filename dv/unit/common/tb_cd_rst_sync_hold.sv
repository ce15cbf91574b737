// cd_rst_sync_hold alone, then as the link reset with an aclk side at random clock ratios

module tb_cd_rst_sync_hold (
    input  bit run,
    input  int seed,
    output bit done,
    output int errors
);

  localparam int DIRECT_ROUNDS = 400;
  localparam int CROSS_ROUNDS = 60;
  localparam int PULSES_PER_RATIO = 20;

  // Clock edges the aclk side needs to take the reset, and the least of each clock's edges
  // that the other side's reset must span
  localparam int ACLK_TAKE_STAGES = 3;
  localparam int MIN_OTHER_EDGES = 3;

  real        lclk_half = 1.0;
  real        aclk_half = 5.0;
  bit         lclk_run = 1'b0;
  bit         aclk_run = 1'b0;
  logic       lclk = 1'b0;
  logic       aclk = 1'b0;
  logic       rst_in_n = 1'b1;
  logic       direct_ok = 1'b0;
  bit         direct = 1'b1;
  logic       release_ok;
  logic       rst_out_n;

  cd_rst_sync_hold u_dut (
      .clk       (lclk),
      .rst_in_n  (rst_in_n),
      .release_ok(release_ok),
      .rst_out_n (rst_out_n)
  );

  always begin
    #(lclk_half);
    if (lclk_run) lclk = ~lclk;
  end

  // Periods are whole multiples of 10 ps. The aclk edges sit 2 ps after the lclk grid and the
  // stimulus 4 ps after it, so no two events of different sources ever share a time step.
  initial begin
    #0.002;
    forever begin
      #(aclk_half);
      if (aclk_run) aclk = ~aclk;
    end
  end

  // Aclk side of the link reset: caught at once so that a short pulse is not lost, taken at an
  // aclk edge two or three cycles after it was asserted, and reported back through two lclk flops
  logic [1:0] aclk_catch = 2'b11;
  logic [ACLK_TAKE_STAGES-2:0] aclk_take = '0;
  logic aclk_in_reset = 1'b0;
  logic [1:0] lclk_back = 2'b00;

  always @(posedge aclk or negedge rst_out_n) begin
    if (!rst_out_n) aclk_catch <= 2'b00;
    else aclk_catch <= {aclk_catch[0], 1'b1};
  end

  always @(posedge aclk) {aclk_in_reset, aclk_take} <= {aclk_take, ~aclk_catch[1]};

  always @(posedge lclk) lclk_back <= {lclk_back[0], aclk_in_reset};

  assign release_ok = direct ? direct_ok : lclk_back[1];

  // Release model: the first lclk edge with rst_in_n high that samples release_ok high is edge k,
  // and the two-flop release that follows puts the rise at edge k+2
  int  edges_since_ok = -1;
  int  latency_count[4];
  int  releases = 0;

  always @(posedge lclk or negedge rst_in_n) begin
    if (!rst_in_n) edges_since_ok <= -1;
    else if (edges_since_ok >= 0) edges_since_ok <= edges_since_ok + 1;
    else if (release_ok === 1'b1) edges_since_ok <= 0;
  end

  // Random initial values settle with the first reset
  bit armed = 1'b0;

  always @(negedge lclk) begin
    #0.001;
    if (!armed) begin
    end else if (rst_in_n === 1'b0 || edges_since_ok < 2) begin
      if (rst_out_n !== 1'b0) begin
        $display("ERROR: rst_out_n %b with rst_in_n %b, %0d edges after release_ok was seen",
                 rst_out_n, rst_in_n, edges_since_ok);
        errors++;
      end
    end else if (rst_out_n !== 1'b1) begin
      $display("ERROR: rst_out_n %b %0d edges after release_ok was seen", rst_out_n,
               edges_since_ok);
      errors++;
    end
  end

  // Asynchronous assertion, also with the clock stopped
  always @(negedge rst_in_n) begin
    #0.01;
    if (rst_out_n !== 1'b0) begin
      $display("ERROR: rst_out_n %b 10 ps after rst_in_n fell", rst_out_n);
      errors++;
    end
  end

  // Glitch-free output: it rises only at an lclk edge with rst_in_n high and falls only with
  // rst_in_n, and every rise is counted by its latency
  realtime last_lclk_rise = -1.0;
  always @(posedge lclk) last_lclk_rise = $realtime;

  always @(rst_out_n) begin
    if (!armed) begin
    end else if (rst_out_n === 1'b1) begin
      if ($realtime != last_lclk_rise || rst_in_n !== 1'b1) begin
        $display("ERROR: rst_out_n rose at %0t away from an lclk edge (last %0t) or with rst_in_n %b",
                 $realtime, last_lclk_rise, rst_in_n);
        errors++;
      end
      releases++;
      if (edges_since_ok >= 0 && edges_since_ok < 4) latency_count[edges_since_ok]++;
    end else if (rst_out_n === 1'b0) begin
      if (rst_in_n !== 1'b0) begin
        $display("ERROR: rst_out_n fell at %0t with rst_in_n high", $realtime);
        errors++;
      end
    end else begin
      $display("ERROR: rst_out_n %b at %0t", rst_out_n, $realtime);
      errors++;
    end
  end

  // Both sides of the crossing: the aclk side is in reset when the lclk side leaves it, and each
  // side's reset spans three edges of the other clock
  int aclk_edges_in_reset = 0;
  int lclk_edges_in_aclk_reset = 0;
  int least_aclk_edges = 1 << 30;
  int least_lclk_edges = 1 << 30;

  always @(posedge aclk) if (rst_out_n === 1'b0) aclk_edges_in_reset++;
  always @(posedge lclk) if (aclk_in_reset === 1'b1) lclk_edges_in_aclk_reset++;

  always @(posedge rst_out_n) begin
    if (!direct) begin
      if (aclk_in_reset !== 1'b1) begin
        $display("ERROR: link reset released at %0t before the aclk side took it", $realtime);
        errors++;
      end
      if (aclk_edges_in_reset < MIN_OTHER_EDGES) begin
        $display("ERROR: link reset of %0d aclk edges released at %0t", aclk_edges_in_reset,
                 $realtime);
        errors++;
      end
      if (aclk_edges_in_reset < least_aclk_edges) least_aclk_edges = aclk_edges_in_reset;
    end
  end

  always @(negedge rst_out_n) aclk_edges_in_reset = 0;

  always @(negedge aclk_in_reset) begin
    if (!direct) begin
      if (lclk_edges_in_aclk_reset < MIN_OTHER_EDGES) begin
        $display("ERROR: aclk side left reset at %0t after %0d lclk edges", $realtime,
                 lclk_edges_in_aclk_reset);
        errors++;
      end
      if (lclk_edges_in_aclk_reset < least_lclk_edges)
        least_lclk_edges = lclk_edges_in_aclk_reset;
    end
  end

  always @(posedge aclk_in_reset) lclk_edges_in_aclk_reset = 0;

  // Wait about `ns`, ending on the stimulus grid
  task automatic pause(real ns);
    realtime target = $realtime + ns;
    target = 0.005 * $floor(target / 0.005) + 0.004;
    if (target < $realtime + 0.0045) target += 0.005;
    #(target - $realtime);
  endtask

  task automatic lclk_edges(int count);
    repeat (count) @(negedge lclk);
  endtask

  // A time away from every lclk edge, so that the async checks see no edge in between
  task automatic off_edge_delay();
    @(posedge lclk);
    #(lclk_half * (0.2 + 0.6 * real'($urandom % 100) / 100.0));
  endtask

  // One reset with release_ok driven here: stale high, raised late, or pulsed in reset only
  task automatic direct_round();
    int kind = $urandom % 4;
    bit stop_clock = ($urandom % 4) == 0;
    int waited;
    off_edge_delay();
    if (stop_clock) lclk_run = 1'b0;
    rst_in_n = 1'b0;
    if (stop_clock) begin
      #(20.0 + $urandom % 50);
      lclk_run = 1'b1;
    end
    direct_ok = kind == 0 || kind == 3 ? 1'b1 : 1'b0;
    lclk_edges($urandom % 6);
    if (kind == 2) begin
      direct_ok = 1'b1;
      lclk_edges(1 + $urandom % 3);
      direct_ok = 1'b0;
    end
    off_edge_delay();
    rst_in_n = 1'b1;

    // Raised late, or only in reset: no release until release_ok is seen after the rise
    if (kind == 1 || kind == 2) begin
      lclk_edges(1 + $urandom % 12);
      if (rst_out_n !== 1'b0) begin
        $display("ERROR: released without release_ok (round kind %0d)", kind);
        errors++;
      end
      direct_ok = 1'b1;
    end

    // Another fall while the release waits
    if (kind == 3 && ($urandom % 2)) begin
      @(posedge lclk);
      #(lclk_half * 0.5);
      rst_in_n = 1'b0;
      lclk_edges(1 + $urandom % 3);
      off_edge_delay();
      rst_in_n = 1'b1;
    end

    waited = 0;
    while (rst_out_n !== 1'b1 && waited < 8) begin
      @(negedge lclk);
      waited++;
    end
    if (rst_out_n !== 1'b1) begin
      $display("ERROR: no release 8 edges after release_ok (round kind %0d)", kind);
      errors++;
    end
    lclk_edges($urandom % 4);
    direct_ok = $urandom % 2;
    lclk_edges(1 + $urandom % 4);
  endtask

  // Link resets against the aclk side: pulses from a few picoseconds to tens of aclk cycles,
  // sometimes a second one before the release, and the next only once both sides have settled
  task automatic cross_round();
    real lclk_ns = 1.0 + real'($urandom % 2000) / 100.0;
    real aclk_ns = 1.0 + real'($urandom % 2000) / 100.0;
    bit settled;
    lclk_half = lclk_ns / 2.0;
    aclk_half = aclk_ns / 2.0;
    settle(lclk_ns + aclk_ns, settled);
    for (int pulse = 0; pulse < PULSES_PER_RATIO; pulse++) begin
      int shape = $urandom % 3;
      pause(real'($urandom % 1000) / 100.0);
      rst_in_n = 1'b0;
      case (shape)
        0: pause(0.005 + real'($urandom % 100) / 1000.0);
        1: pause(real'($urandom % 100) / 100.0 * lclk_ns * 3.0);
        default: pause(real'($urandom % 100) / 100.0 * aclk_ns * 20.0);
      endcase
      rst_in_n = 1'b1;
      // A pulse after the release would find release_ok still high from this one
      if ($urandom % 5 == 0) begin
        pause(real'($urandom % 100) / 100.0 * lclk_ns * 4.0);
        if (rst_out_n === 1'b0) rst_in_n = 1'b0;
        pause(real'($urandom % 100) / 100.0 * lclk_ns * 2.0);
        rst_in_n = 1'b1;
      end
      settle(lclk_ns + aclk_ns, settled);
      if (!settled) begin
        $display("ERROR: link reset still held 400 steps after rst_in_n rose (lclk %.2f ns, aclk %.2f ns)",
                 lclk_ns, aclk_ns);
        errors++;
        return;
      end
    end
  endtask

  // Wait until the link reset is released and the aclk side has left reset too
  task automatic settle(input real step, output bit settled);
    int waited = 0;
    while ((rst_out_n !== 1'b1 || aclk_in_reset !== 1'b0 || release_ok !== 1'b0) && waited < 400) begin
      pause(step);
      waited++;
    end
    settled = rst_out_n === 1'b1 && aclk_in_reset === 1'b0 && release_ok === 1'b0;
  endtask

  initial begin
    wait (run);
    void'($urandom(seed));
    lclk_half = 2.0;
    lclk_run = 1'b1;
    aclk_run = 1'b1;
    #0.7 rst_in_n = 1'b0;
    lclk_edges(4);
    armed = 1'b1;
    direct_ok = 1'b1;
    rst_in_n = 1'b1;
    lclk_edges(6);

    for (int round = 0; round < DIRECT_ROUNDS; round++) direct_round();
    if (latency_count[2] == 0) begin
      $display("ERROR: no release was timed from release_ok");
      errors++;
    end
    $display("rst_sync_hold direct: %0d releases, %0d at edge k+2 after release_ok", releases,
             latency_count[2]);

    // The aclk side drives release_ok from here on
    direct = 1'b0;
    for (int round = 0; round < CROSS_ROUNDS; round++) cross_round();
    $display("rst_sync_hold cross: %0d ratios, least %0d aclk edges in a link reset, least %0d lclk edges in the aclk side's",
             CROSS_ROUNDS, least_aclk_edges, least_lclk_edges);
    if (least_aclk_edges == 1 << 30 || least_lclk_edges == 1 << 30) begin
      $display("ERROR: no link reset was released against the aclk side");
      errors++;
    end
    $display("rst_sync_hold: %0d errors", errors);
    done = 1'b1;
  end

endmodule
