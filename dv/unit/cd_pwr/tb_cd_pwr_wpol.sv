// Width policy bench: one cd_pwr with a load model, a transmit width model in
// place of cd_trn and a reference model of the policy that works in percent

module tb_cd_pwr_wpol (
    input logic lclk,
    input logic aclk
);

  localparam int LANES = 18;
  localparam int MSG_W = 54;
  localparam int EVAL_LATENCY = 3;
  localparam int SLACK = 2;
  localparam int CHANGE_CYCLES = 60;
  localparam int IDLE_LIMIT = 40;
  localparam logic [1:0] X16 = 2'd0;
  localparam logic [1:0] X8 = 2'd1;
  localparam logic [1:0] X4 = 2'd2;

  int errors = 0;
  int windows = 0;
  int narrowed = 0;
  int standby_checked = 0;

  logic rst_n = 1'b0;
  logic wpol_en = 1'b0;
  logic [15:0] window = 16'd200;
  logic [6:0] x8_pct = 7'd30;
  logic [6:0] x4_pct = 7'd12;
  logic [7:0] backlog_thr = 8'd16;
  logic standby_en = 1'b0;
  int idle_limit = IDLE_LIMIT;

  // Load model: queued keeps the window running, flits are random pulses
  logic queued = 1'b0;
  logic tx_busy = 1'b0;
  int tx_pml = 0;
  int rx_pml = 0;
  logic tx_flit;
  logic rx_flit;
  logic [8:0] backlog = 9'd0;

  // Transmit width model: a change takes CHANGE_CYCLES busy cycles
  logic [1:0] applied = X16;
  logic narrow;
  int change_count = 0;
  logic changing = 1'b0;

  logic [2*LANES-1:0] phy_pwr_req;
  logic [2*LANES-1:0] phy_pwr_ack;
  logic pwr_rtx_tx_on;
  logic [1:0] pwr_trn_width;
  logic lanes_up;

  cd_pwr #(
      .LANES(LANES),
      .MSG_W(MSG_W)
  ) u_pwr (
      .aclk              (aclk),
      .arst_n            (rst_n),
      .lclk              (lclk),
      .lrst_n            (rst_n),
      .lnk_in_reset      (1'b0),
      .port_pwr_valid    (1'b0),
      .qreqn             (1'b1),
      .qacceptn          (),
      .qdeny             (),
      .qactive           (),
      .phy_pwr_req       (phy_pwr_req),
      .phy_pwr_ack       (phy_pwr_ack),
      .phy_pll_lock      ({LANES{1'b1}}),
      .pwr_core_clk_en   (),
      .pwr_tx_clk_en     (),
      .pwr_lnk_hold      (),
      .link_pwr_en       (),
      .trn_pwr_lane_en   ({LANES{1'b1}}),
      .pwr_trn_lanes_up  (lanes_up),
      .pwr_trn_sleep     (),
      .pwr_trn_wake      (),
      .pwr_trn_hold      (),
      .trn_link_up       (1'b1),
      .cfg_retrain       (1'b0),
      .rtx_pwr_retrain   (1'b0),
      .pwr_rtx_tx_on     (pwr_rtx_tx_on),
      .rtx_pwr_tx_busy   (tx_busy | changing | replay_busy),
      .pwr_port_block    (),
      .axs_pwr_idle      (~queued),
      .axm_pwr_idle      (1'b1),
      .stm_pwr_idle      (1'b1),
      .pck_pwr_idle      (1'b1),
      .upk_pwr_idle      (1'b1),
      .crd_pwr_idle      (1'b1),
      .rtx_pwr_idle      (1'b1),
      .rtx_pwr_flit_sent (tx_flit | side_tx | lm_tx_flit | lm_tx_replay),
      .rtx_pwr_flit_acc  (rx_flit | side_rx | lm_rx_flit),
      .pck_pwr_wlm       (lm_tx_mark),
      .rtx_pwr_new_ready (1'b1),
      .rtx_pwr_lm_replay (lm_tx_replay),
      .upk_pwr_wlm       (lm_rx_report),
      .pck_pwr_backlog   (backlog),
      .trn_pwr_narrow    (narrow),
      .trn_pwr_tx_width  (applied),
      .trn_pwr_rx_width  (2'b00),
      .pwr_trn_width     (pwr_trn_width),
      .sbd_pwr_valid     (1'b0),
      .sbd_pwr_msg       ({MSG_W{1'b0}}),
      .pwr_sbd_ready     (),
      .pwr_sbd_valid     (),
      .pwr_sbd_msg       (),
      .sbd_pwr_ready     (1'b1),
      .sbd_pwr_busy      (1'b0),
      .sbd_pwr_req_start (1'b0),
      .sbd_pwr_lost      (2'b00),
      .cfg_wpol_en       (wpol_en),
      .cfg_idle_timer    (16'(idle_limit)),
      .cfg_wpol_window   (window),
      .cfg_wpol_thr      ({8'd0, backlog_thr, 1'b0, x4_pct, 1'b0, x8_pct}),
      .cfg_qstate        (2'd2),
      .cfg_standby_en    (standby_en),
      .cfg_qaccept_to    (16'd1024),
      .cfg_qactive_idle  (16'd200),
      .pwr_reg_pstate    (),
      .pwr_reg_wake_valid(),
      .pwr_reg_wake_lat  ()
  );

  // PHY: every request acknowledged four cycles later
  logic [2*LANES-1:0] phy_req_d[4];
  always @(posedge lclk) begin
    phy_req_d[0] <= phy_pwr_req;
    for (int i = 1; i < 4; i++) phy_req_d[i] <= phy_req_d[i-1];
  end
  assign phy_pwr_ack = rst_n ? phy_req_d[3] : {LANES{2'd1}};

  // Width LM flits, which are no load and which the reference model never
  // sees. Every change we start sends one, marked a cycle ahead as cd_pck
  // does, and the partner's LM arrives a few cycles later and is reported two
  // cycles after its flit, as cd_upk does. A load flit never shares their cycle.
  logic lm_tx_mark = 1'b0;
  logic lm_tx_flit = 1'b0;
  logic lm_rx_flit = 1'b0;
  logic lm_rx_report = 1'b0;
  logic lm_rx_flit_d = 1'b0;
  logic [7:0] lm_rx_due = 8'd0;
  int lm_sent = 0;
  int lm_received = 0;

  // Replays of the LM flit, each replay_gap cycles after the one before, as
  // the replay timer would send them
  int lm_replays = 0;
  int replay_gap = 30;
  int replay_left = 0;
  int replay_timer = 0;
  logic lm_tx_replay = 1'b0;
  int lm_replayed = 0;
  logic replay_busy;

  // Load flits placed on the LM mark and on the LM report. On receive, one
  // is accepted a cycle before the LM flit, so cd_pwr counts it in the cycle
  // of the report, and one is accepted in the cycle of the report itself.
  logic same_cycle = 1'b0;
  logic side_tx = 1'b0;
  logic side_rx = 1'b0;
  int side_tx_count = 0;
  int side_rx_count = 0;

  // Flit pulses, random per mille or one every period cycles
  int tx_period = 0;
  int rx_period = 0;
  int tick = 0;
  always @(posedge lclk) begin
    tick <= tick + 1;
    tx_flit <= !lm_tx_mark && queued && ((int'($urandom_range(
        0, 999
    )) < tx_pml) || (tx_period > 0 && tick % (tx_period > 0 ? tx_period : 1) == 0));
    rx_flit <= !lm_rx_due[7] && queued && ((int'($urandom_range(
        0, 999
    )) < rx_pml) || (rx_period > 0 && tick % (rx_period > 0 ? rx_period : 1) == 0));
  end

  // Width model; it widens ahead of narrowing, as cd_trn would
  assign narrow = (applied != X16) | changing;
  always @(posedge lclk) begin
    lm_tx_mark <= 1'b0;
    side_tx <= 1'b0;
    side_rx <= same_cycle & (lm_rx_due[6] | lm_rx_flit_d);
    if (side_tx) side_tx_count++;
    if (side_rx) side_rx_count++;
    lm_tx_flit <= lm_tx_mark;
    lm_rx_due <= {lm_rx_due[6:0], 1'b0};
    lm_rx_flit <= lm_rx_due[7];
    lm_rx_flit_d <= lm_rx_flit;
    lm_rx_report <= lm_rx_flit_d;
    if (lm_tx_flit) lm_sent++;
    if (lm_rx_report) lm_received++;
    if (!rst_n) begin
      applied <= X16;
      changing <= 1'b0;
      change_count <= 0;
    end else if (!changing && pwr_trn_width != applied && pwr_rtx_tx_on) begin
      changing <= 1'b1;
      change_count <= 0;
      lm_tx_mark <= wpol_en;
      side_tx <= wpol_en & same_cycle;
      lm_rx_due[0] <= wpol_en;
    end else if (changing) begin
      change_count <= change_count + 1;
      if (change_count == CHANGE_CYCLES) begin
        changing <= 1'b0;
        applied  <= pwr_trn_width;
      end
    end
  end

  always @(posedge lclk) begin
    lm_tx_replay <= 1'b0;
    if (!rst_n) begin
      replay_left <= 0;
    end else if (lm_tx_flit) begin
      replay_left  <= lm_replays;
      replay_timer <= replay_gap;
    end else if (replay_left > 0) begin
      if (replay_timer == 0) begin
        lm_tx_replay <= 1'b1;
        lm_replayed++;
        replay_left  <= replay_left - 1;
        replay_timer <= replay_gap;
      end else begin
        replay_timer <= replay_timer - 1;
      end
    end
  end

  // The unacknowledged LM flit keeps the transmitter busy
  assign replay_busy = (replay_left > 0) | lm_tx_replay;

  // Reference model: windows of lclk cycles, load in percent of x16
  int ref_cycles = 0;
  int ref_tx = 0;
  int ref_rx = 0;
  logic [1:0] ref_width = X16;
  int ref_settle = 0;

  // Percentages as integers: load * cycles against percent * cycles
  function automatic logic [1:0] decide(logic [1:0] cur, longint flits, longint span);
    longint load = 400 * flits;
    longint lim8 = longint'(x8_pct) * span;
    longint lim4 = longint'(x4_pct) * span;
    longint up8 = lim8 + lim8 / 2;
    longint up4 = lim4 + lim4 / 2;
    if (flits == 0) return cur;
    case (cur)
      X16: begin
        if (load < lim4) return X4;
        if (load < lim8) return X8;
        return X16;
      end
      X8: begin
        if (load >= up8) return X16;
        if (load < lim4) return X4;
        return X8;
      end
      default: begin
        if (load >= up8) return X16;
        if (load >= up4) return X8;
        return X4;
      end
    endcase
  endfunction

  logic stby_due_ref;
  assign stby_due_ref = u_pwr.u_stby.stby_due;

  // An idle time of IDLE cycles returns to x16 and restarts the window
  int ref_idle = 0;

  // cd_pwr counts received flits three cycles late, behind cd_upk's LM report
  logic [2:0] ref_rx_delay = 3'b000;
  always @(posedge lclk)
    ref_rx_delay <= {ref_rx_delay[1:0], (rx_flit | side_rx) & rst_n & wpol_en};

  always @(posedge lclk) begin
    logic busy;
    logic idle_done;
    logic [1:0] next;
    longint tx_total;
    longint rx_total;
    longint span;
    busy = queued | tx_busy | changing | replay_busy;
    idle_done = (ref_idle >= idle_limit);
    if (!rst_n || !wpol_en || busy) ref_idle <= 0;
    else if (!idle_done) ref_idle <= ref_idle + 1;
    if (ref_settle > 0) ref_settle <= ref_settle - 1;
    if (!rst_n || !wpol_en) begin
      ref_cycles <= 0;
      ref_tx <= 0;
      ref_rx <= 0;
      if (ref_width != X16) ref_settle <= SLACK;
      ref_width <= X16;
    end else if (backlog > {1'b0, backlog_thr} || stby_due_ref || idle_done) begin
      ref_cycles <= 0;
      ref_tx <= 0;
      ref_rx <= 0;
      if (ref_width != X16) ref_settle <= SLACK;
      ref_width <= X16;
    end else begin
      tx_total = ref_tx + int'((tx_flit | side_tx) & ~lm_tx_replay);
      rx_total = ref_rx + int'(ref_rx_delay[2]);
      span     = ref_cycles + 1;
      if (span == longint'(window)) begin
        next = decide(ref_width, (tx_total > rx_total) ? tx_total : rx_total, span);
        windows++;
        if (next != ref_width) begin
          ref_settle <= EVAL_LATENCY + SLACK;
          if (next > ref_width) narrowed++;
        end
        ref_width <= next;
        ref_cycles <= 0;
        ref_tx <= 0;
        ref_rx <= 0;
      end else begin
        ref_cycles <= int'(span);
        ref_tx <= int'(tx_total);
        ref_rx <= int'(rx_total);
      end
    end
  end

  // The policy output follows the model once a change has settled
  always @(posedge lclk) begin
    if (rst_n && ref_settle == 0 && pwr_trn_width != ref_width) begin
      if (errors < 10)
        $display("ERROR %t wpol width %0d, model %0d", $time, pwr_trn_width, ref_width);
      errors++;
    end
  end

  // STANDBY only at full width
  logic tx_on_d = 1'b1;
  always @(posedge lclk) begin
    tx_on_d <= pwr_rtx_tx_on;
    if (rst_n && tx_on_d && !pwr_rtx_tx_on) begin
      standby_checked++;
      if (applied != X16 || changing) begin
        $display("ERROR %t STANDBY entered at width %0d", $time, applied);
        errors++;
      end
    end
  end

  task automatic cycles(int n);
    repeat (n) @(posedge lclk);
  endtask

  task automatic expect_width(logic [1:0] want, string what);
    if (pwr_trn_width != want) begin
      $display("ERROR wpol %s: width %0d, expected %0d", what, pwr_trn_width, want);
      errors++;
    end else begin
      $display("wpol %s: width %0d", what, pwr_trn_width);
    end
  endtask

  // Steady load: one flit (four beats) every period cycles
  task automatic steady(int tx, int rx, int n);
    @(negedge lclk);
    queued = 1'b1;
    tx_period = tx;
    rx_period = rx;
    cycles(n);
    @(negedge lclk);
    tx_period = 0;
    rx_period = 0;
  endtask

  task automatic load(int tx, int rx, int n);
    @(negedge lclk);
    queued = 1'b1;
    tx_pml = tx;
    rx_pml = rx;
    cycles(n);
    @(negedge lclk);
    tx_pml = 0;
    rx_pml = 0;
  endtask

  // Windows start afresh when the policy is turned off and on
  task automatic restart();
    @(negedge lclk);
    wpol_en = 1'b0;
    cycles(3);
    @(negedge lclk);
    wpol_en = 1'b1;
  endtask

  task automatic run();
    int entries;
    cycles(5);
    @(negedge lclk);
    rst_n = 1'b1;
    cycles(20);

    // Policy off: light load keeps x16
    steady(20, 40, 1000);
    expect_width(X16, "off, light load");

    @(negedge lclk);
    wpol_en = 1'b1;

    // Light steady load (20 percent of x16) narrows to x8
    steady(20, 50, 3 * int'(window));
    expect_width(X8, "light load");

    // Lighter load (8 percent), taken by the receive side, narrows to x4
    steady(200, 50, 3 * int'(window));
    expect_width(X4, "lighter load from the receive side");

    // Moderate load (15 percent) is inside the hysteresis band at x4
    steady(27, 0, 3 * int'(window));
    expect_width(X4, "hysteresis at x4");

    // Heavy load widens through the window
    steady(6, 8, 3 * int'(window));
    expect_width(X16, "heavy load");

    // Busy windows without data flits never narrow, nor do idle ones
    restart();
    load(0, 0, 4 * int'(window));
    expect_width(X16, "busy without data");
    @(negedge lclk);
    queued = 1'b0;
    cycles(4 * int'(window));
    expect_width(X16, "idle");

    // Backlog widens at once
    steady(20, 0, 3 * int'(window));
    expect_width(X8, "narrowed again");
    @(negedge lclk);
    backlog = 9'(backlog_thr) + 9'd1;
    cycles(2);
    expect_width(X16, "backlog");
    @(negedge lclk);
    backlog = 9'd0;
    cycles(10);

    // Short bursts between idle times never complete a window
    for (int n = 0; n < 20; n++) begin
      steady(30, 30, 60);
      @(negedge lclk);
      queued = 1'b0;
      cycles(IDLE_LIMIT + 30);
    end
    expect_width(X16, "short bursts between idle times");

    // Gaps shorter than the idle time count towards the window
    for (int n = 0; n < 3 * int'(window) / 70 + 1; n++) begin
      steady(40, 0, 40);
      @(negedge lclk);
      queued = 1'b0;
      cycles(IDLE_LIMIT - 10);
    end
    expect_width(X4, "light bursts with short gaps");
    cycles(IDLE_LIMIT + 10);
    expect_width(X16, "idle time after light bursts");
    cycles(CHANGE_CYCLES + 10);

    // With STANDBY off a narrowed transmitter still returns to x16 when idle
    steady(20, 0, 3 * int'(window));
    expect_width(X8, "narrowed, STANDBY off");
    wait (!changing && applied == X8);
    @(negedge lclk);
    queued = 1'b0;
    cycles(IDLE_LIMIT + 10);
    expect_width(X16, "idle time, STANDBY off");
    cycles(CHANGE_CYCLES + 10);

    // With an idle time longer than the window, the window after a return
    // completes. The width LMs of the return are no load, so the idle link
    // stays at x16.
    @(negedge lclk);
    idle_limit = 2 * int'(window);
    steady(20, 0, 3 * int'(window));
    expect_width(X8, "narrowed, long idle time");
    wait (!changing && applied == X8);
    @(negedge lclk);
    queued = 1'b0;
    cycles(idle_limit + int'(window) + CHANGE_CYCLES + 20);
    expect_width(X16, "long idle time");
    cycles(4 * int'(window));
    expect_width(X16, "idle after the return");
    @(negedge lclk);
    idle_limit = IDLE_LIMIT;
    cycles(CHANGE_CYCLES + 10);

    // STANDBY while narrowed: the idle transmitter first returns to x16
    steady(20, 0, 3 * int'(window));
    expect_width(X8, "narrowed before idle");
    wait (!changing && applied == X8);
    @(negedge lclk);
    queued = 1'b0;
    standby_en = 1'b1;
    entries = standby_checked;
    cycles(400);
    if (standby_checked == entries) begin
      $display("ERROR wpol: no STANDBY entry after returning to x16");
      errors++;
    end
    expect_width(X16, "after STANDBY entry");
    @(negedge lclk);
    standby_en = 1'b0;
    cycles(20);

    // Random loads, thresholds and windows
    for (int round = 0; round < 30; round++) begin
      // Configuration changes restart the windows
      @(negedge lclk);
      wpol_en = 1'b0;
      window  = 16'($urandom_range(64, 400));
      x8_pct  = 7'($urandom_range(10, 50));
      x4_pct  = 7'($urandom_range(2, 20));
      cycles(3);
      @(negedge lclk);
      wpol_en = 1'b1;
      load(int'($urandom_range(0, 200)), int'($urandom_range(0, 200)), int'($urandom_range(100, 1500
           )));
      if (round % 5 == 4) begin
        @(negedge lclk);
        backlog = 9'($urandom_range(0, 40));
        cycles(int'($urandom_range(1, 50)));
        @(negedge lclk);
        backlog = 9'd0;
      end
      if (round % 3 == 2) begin
        @(negedge lclk);
        queued = 1'b0;
        cycles(int'($urandom_range(10, 300)));
      end
    end
    @(negedge lclk);
    queued = 1'b0;
    cycles(20);
    $display("wpol: %0d windows judged, %0d narrowings, %0d STANDBY entries, %0d/%0d width LMs",
             windows, narrowed, standby_checked, lm_sent, lm_received);
    if (narrowed == 0 || standby_checked == 0 || lm_received == 0) begin
      $display("ERROR wpol: a case was never reached");
      errors++;
    end
  endtask

  // Out of reset with the policy on
  task automatic release_with_policy();
    cycles(5);
    @(negedge lclk);
    rst_n = 1'b1;
    cycles(20);
    @(negedge lclk);
    wpol_en = 1'b1;
  endtask

  // The idle return of VR-3 with its LM flit replayed twice by the timer
  // while the window that the return started runs. Replays of the LM flit
  // are no load either, so the idle link stays at x16.
  task automatic run_replay();
    release_with_policy();
    idle_limit = 2 * int'(window);
    lm_replays = 2;
    replay_gap = 40;
    for (int round = 0; round < 3; round++) begin
      steady(20, 0, 3 * int'(window));
      expect_width(X8, "narrowed before the return");
      wait (!changing && applied == X8);
      @(negedge lclk);
      queued = 1'b0;
      cycles(idle_limit + int'(window) + CHANGE_CYCLES + 20);
      expect_width(X16, "return with a replayed LM");
      cycles(4 * int'(window));
      expect_width(X16, "idle after a replayed LM");
    end
    @(negedge lclk);
    idle_limit = IDLE_LIMIT;
    cycles(20);
    $display("wpol_replay: %0d windows judged, %0d width LMs sent, %0d replayed", windows,
             lm_sent, lm_replayed);
    if (lm_replayed < 6) begin
      $display("ERROR wpol_replay: %0d LM replays, 6 expected", lm_replayed);
      errors++;
    end
  endtask

  // A load flit shares the cycle of every LM mark and of every LM report,
  // with width changes both ways, then random rounds. The flit counts as load
  // and the LM still skips its own flit.
  task automatic run_same_cycle();
    release_with_policy();
    same_cycle = 1'b1;
    for (int round = 0; round < 4; round++) begin
      steady(20, 50, 3 * int'(window));
      expect_width(X8, "light load");
      steady(200, 50, 3 * int'(window));
      expect_width(X4, "lighter load");
      steady(6, 8, 3 * int'(window));
      expect_width(X16, "heavy load");
    end
    for (int round = 0; round < 20; round++) begin
      @(negedge lclk);
      wpol_en = 1'b0;
      window  = 16'($urandom_range(64, 400));
      x8_pct  = 7'($urandom_range(10, 50));
      x4_pct  = 7'($urandom_range(2, 20));
      cycles(3);
      @(negedge lclk);
      wpol_en = 1'b1;
      load(int'($urandom_range(0, 200)), int'($urandom_range(0, 200)), int'($urandom_range(100, 1500
           )));
    end
    @(negedge lclk);
    queued = 1'b0;
    same_cycle = 1'b0;
    cycles(20);
    $display("wpol_same_cycle: %0d windows judged, %0d narrowings, %0d/%0d load flits beside an LM mark/report",
             windows, narrowed, side_tx_count, side_rx_count);
    if (side_tx_count < 10 || side_rx_count < 20) begin
      $display("ERROR wpol_same_cycle: too few load flits beside an LM");
      errors++;
    end
  endtask

  // Idle gaps at the edge of the idle time while narrowed. A gap one cycle
  // short of CD_PWR_CFG.IDLE keeps the width, and a gap of exactly IDLE cycles
  // returns to x16 at once. The first rounds use the reset idle time and the
  // floor of 8, the rest random ones.
  task automatic run_idle_edge();
    release_with_policy();
    for (int round = 0; round < 6; round++) begin
      @(negedge lclk);
      idle_limit = (round == 0) ? IDLE_LIMIT : (round == 1) ? 8 : int'($urandom_range(9, 60));
      steady(20, 0, 3 * int'(window));
      expect_width(X8, "narrowed");
      wait (!changing && applied == X8);

      // Bursts at 40 percent between gaps just short of the idle time stay at x8
      @(negedge lclk);
      tx_period = 10;
      for (int gap = 0; gap < 4; gap++) begin
        cycles(60);
        @(negedge lclk);
        queued = 1'b0;
        cycles(idle_limit - 1);
        @(negedge lclk);
        queued = 1'b1;
      end
      cycles(2 * EVAL_LATENCY);
      expect_width(X8, $sformatf("gaps of %0d cycles, idle time %0d", idle_limit - 1, idle_limit));

      cycles(60);
      @(negedge lclk);
      queued = 1'b0;
      cycles(idle_limit);
      @(negedge lclk);
      queued = 1'b1;
      cycles(2 * EVAL_LATENCY);
      expect_width(X16, $sformatf("gap of %0d cycles, idle time %0d", idle_limit, idle_limit));
      @(negedge lclk);
      tx_period = 0;
      queued = 1'b0;
      cycles(idle_limit + CHANGE_CYCLES + 10);
    end
    @(negedge lclk);
    idle_limit = IDLE_LIMIT;
    cycles(20);
    $display("wpol_idle_edge: %0d windows judged, %0d narrowings", windows, narrowed);
  endtask

endmodule
