// Two cd_pwr back to back through a sideband model, each with a PHY model,
// a link-state model and traffic, driven through their Q-Channels

module tb_cd_pwr;

  localparam int LANES = 18;
  localparam int MSG_W = 54;
  localparam logic [5:0] OP_REQ = 6'h08;
  localparam logic [5:0] OP_ACCEPT = 6'h09;
  localparam logic [5:0] OP_DENY = 6'h0A;
  localparam logic [5:0] OP_ABORT = 6'h0B;
  localparam logic [5:0] OP_WAKE = 6'h0C;
  localparam logic [1:0] T_DOWN = 2'd0;
  localparam logic [1:0] T_ACTIVE = 2'd2;
  localparam int WATCHDOG_ACLK = 400000;
  localparam int UP_LIMIT_LCLK = 60000;
  localparam int ASLEEP_LIMIT_ACLK = 4000;

  // Clocks and resets
  logic lclk = 1'b0;
  logic aclk = 1'b0;
  logic tb_rst_n = 1'b1;
  logic [1:0] lrst_in_n = 2'b11;
  logic [1:0] arst_in_n = 2'b11;

  // Every reset falls once before the first clock edge, so that the
  // asynchronous resets fire from any initial state. The auxiliary reset
  // comes first because it clears the OFF hold that feeds the link reset.
  initial begin
    #0.3;
    tb_rst_n  = 1'b0;
    arst_in_n = 2'b00;
    #0.3;
    arst_in_n = 2'b11;
    #0.3;
    lrst_in_n = 2'b00;
    arst_in_n = 2'b00;
  end

  always #1.042 lclk = ~lclk;
  always #5 aclk = ~aclk;

  // Each die's lclk, which the SoC can stop while the die is in Q_STOPPED.
  // The enable changes only while lclk is low.
  logic [1:0] lclk_run = 2'b11;
  logic [1:0] lclk_on = 2'b11;
  logic [1:0] lclk_die;

  always @(negedge lclk) lclk_on <= lclk_run;
  assign lclk_die = {2{lclk}} & lclk_on;

  // Per-die stimulus and configuration
  logic [1:0] qreqn = 2'b11;
  logic [1:0] qacceptn;
  logic [1:0] qdeny;
  logic [1:0] qactive;
  logic [1:0] cfg_qstate[2];
  logic [1:0] cfg_standby_en = 2'b11;
  logic [15:0] cfg_idle_timer[2];
  logic [15:0] cfg_qaccept_to[2];
  logic [15:0] cfg_qactive_idle[2];
  int phy_wake = 20;
  int phy_park_skew = 0;
  logic [1:0] work_in = 2'b00;
  logic [1:0] work_kick = 2'b00;
  logic [1:0] sink_stall = 2'b00;
  logic [1:0] train_go = 2'b00;
  logic [1:0] retrain_go = 2'b00;
  logic [1:0] disable_in = 2'b00;
  logic [1:0] link_down_rx = 2'b00;
  int downs[2];
  int work_pml[2];
  logic [1:0] trn_state[2];
  logic [1:0] lanes_up;
  logic [1:0] fresh;
  logic [1:0] ext_reset;
  int sent[2];
  int acks[2];
  int die_errors[2];
  int mon_errors[2];

  // Sideband client ports, die to model and model to die
  logic [1:0] pwr_sbd_valid;
  logic [MSG_W-1:0] pwr_sbd_msg[2];
  logic [1:0] sbd_pwr_ready;
  logic [1:0] sbd_pwr_valid;
  logic [MSG_W-1:0] sbd_pwr_msg[2];
  logic [1:0] pwr_sbd_ready;
  logic [1:0] sb_busy = 2'b00;
  logic [1:0] sb_req_start = 2'b00;

  tb_cd_pwr_die #(
      .LANES(LANES),
      .MSG_W(MSG_W),
      .NAME ("A")
  ) u_die_a (
      .lclk             (lclk_die[0]),
      .soc_clk          (lclk),
      .aclk             (aclk),
      .tb_rst_n         (tb_rst_n),
      .lrst_in_n        (lrst_in_n[0]),
      .arst_in_n        (arst_in_n[0]),
      .qreqn            (qreqn[0]),
      .qacceptn         (qacceptn[0]),
      .qdeny            (qdeny[0]),
      .qactive          (qactive[0]),
      .pwr_sbd_valid    (pwr_sbd_valid[0]),
      .pwr_sbd_msg      (pwr_sbd_msg[0]),
      .sbd_pwr_ready    (sbd_pwr_ready[0]),
      .sbd_pwr_busy     (sb_busy[0]),
      .sbd_pwr_req_start(sb_req_start[0]),
      .sbd_pwr_valid    (sbd_pwr_valid[0]),
      .sbd_pwr_msg      (sbd_pwr_msg[0]),
      .pwr_sbd_ready    (pwr_sbd_ready[0]),
      .cfg_qstate       (cfg_qstate[0]),
      .cfg_standby_en   (cfg_standby_en[0]),
      .cfg_idle_timer   (cfg_idle_timer[0]),
      .cfg_qaccept_to   (cfg_qaccept_to[0]),
      .cfg_qactive_idle (cfg_qactive_idle[0]),
      .phy_wake         (phy_wake),
      .phy_park_skew    (phy_park_skew),
      .work_in          (work_in[0]),
      .sink_stall       (sink_stall[0]),
      .train_go         (train_go[0]),
      .retrain_go       (retrain_go[0]),
      .disable_in       (disable_in[0]),
      .link_down_rx     (link_down_rx[0]),
      .far_trn_state    (trn_state[1]),
      .far_lanes_up     (lanes_up[1]),
      .far_fresh        (fresh[1]),
      .far_reset        (ext_reset[1]),
      .far_sent         (sent[1]),
      .far_acks         (acks[1]),
      .trn_state        (trn_state[0]),
      .lanes_up         (lanes_up[0]),
      .fresh            (fresh[0]),
      .ext_reset        (ext_reset[0]),
      .sent             (sent[0]),
      .acks             (acks[0]),
      .downs            (downs[0]),
      .errors           (die_errors[0])
  );

  tb_cd_pwr_die #(
      .LANES(LANES),
      .MSG_W(MSG_W),
      .NAME ("B")
  ) u_die_b (
      .lclk             (lclk_die[1]),
      .soc_clk          (lclk),
      .aclk             (aclk),
      .tb_rst_n         (tb_rst_n),
      .lrst_in_n        (lrst_in_n[1]),
      .arst_in_n        (arst_in_n[1]),
      .qreqn            (qreqn[1]),
      .qacceptn         (qacceptn[1]),
      .qdeny            (qdeny[1]),
      .qactive          (qactive[1]),
      .pwr_sbd_valid    (pwr_sbd_valid[1]),
      .pwr_sbd_msg      (pwr_sbd_msg[1]),
      .sbd_pwr_ready    (sbd_pwr_ready[1]),
      .sbd_pwr_busy     (sb_busy[1]),
      .sbd_pwr_req_start(sb_req_start[1]),
      .sbd_pwr_valid    (sbd_pwr_valid[1]),
      .sbd_pwr_msg      (sbd_pwr_msg[1]),
      .pwr_sbd_ready    (pwr_sbd_ready[1]),
      .cfg_qstate       (cfg_qstate[1]),
      .cfg_standby_en   (cfg_standby_en[1]),
      .cfg_idle_timer   (cfg_idle_timer[1]),
      .cfg_qaccept_to   (cfg_qaccept_to[1]),
      .cfg_qactive_idle (cfg_qactive_idle[1]),
      .phy_wake         (phy_wake),
      .phy_park_skew    (phy_park_skew),
      .work_in          (work_in[1]),
      .sink_stall       (sink_stall[1]),
      .train_go         (train_go[1]),
      .retrain_go       (retrain_go[1]),
      .disable_in       (disable_in[1]),
      .link_down_rx     (link_down_rx[1]),
      .far_trn_state    (trn_state[0]),
      .far_lanes_up     (lanes_up[0]),
      .far_fresh        (fresh[0]),
      .far_reset        (ext_reset[0]),
      .far_sent         (sent[0]),
      .far_acks         (acks[0]),
      .trn_state        (trn_state[1]),
      .lanes_up         (lanes_up[1]),
      .fresh            (fresh[1]),
      .ext_reset        (ext_reset[1]),
      .sent             (sent[1]),
      .acks             (acks[1]),
      .downs            (downs[1]),
      .errors           (die_errors[1])
  );

  // STANDBY_EN reaches STANDBY through a two-flop synchronizer
  logic [1:0] standby_en_meta = 2'b11;
  logic [1:0] standby_en_seen = 2'b11;
  always @(posedge lclk) begin
    standby_en_meta <= cfg_standby_en;
    standby_en_seen <= standby_en_meta;
  end

  // STANDBY and residency monitors. The sleep sequencer's transmitter-off
  // flag is read only to tell a SLEEP entry from a STANDBY entry.
  `define TB_MON(die, idx, name) \
  tb_cd_pwr_mon #( \
      .LANES(LANES), \
      .NAME (name) \
  ) u_mon_``die ( \
      .lclk           (lclk_die[idx]), \
      .aclk           (aclk), \
      .lrst_n         (u_die_``die.lrst_n), \
      .arst_n         (u_die_``die.arst_n), \
      .sleep_tx_off   (u_die_``die.u_pwr.pwr_slp_tx_off | u_die_``die.pwr_trn_sleep), \
      .pwr_core_clk_en(u_die_``die.pwr_core_clk_en), \
      .link_pwr_en    (u_die_``die.link_pwr_en), \
      .pwr_rtx_tx_on  (u_die_``die.pwr_rtx_tx_on), \
      .pwr_tx_clk_en  (u_die_``die.pwr_tx_clk_en), \
      .may_sleep      (u_die_``die.axs_pwr_idle && !u_die_``die.port_pwr_valid && \
                       u_die_``die.rtx_pwr_idle && !u_die_``die.rtx_pwr_tx_busy && \
                       u_die_``die.trn_link_up && standby_en_seen[idx]), \
      .cfg_idle_timer (cfg_idle_timer[idx]), \
      .phy_pwr_req    (u_die_``die.phy_pwr_req), \
      .phy_pwr_ack    (u_die_``die.phy_pwr_ack), \
      .phy_pll_lock   (u_die_``die.phy_pll_lock), \
      .lane_en        (u_die_``die.trn_pwr_lane_en), \
      .wake_valid     (u_die_``die.pwr_reg_wake_valid), \
      .wake_lat       (u_die_``die.pwr_reg_wake_lat), \
      .pstate         (u_die_``die.pwr_reg_pstate), \
      .errors         (mon_errors[idx]) \
  );

  `TB_MON(a, 0, "A")
  `TB_MON(b, 1, "B")

  // Sideband model: one message in flight each way. A message may wait
  // behind other clients' frames (sb_ahead cycles with ready low), then
  // behind ACK frames and the quiet time once taken (sb_lead cycles), and
  // is delivered a random number of aclk cycles after its first bit.
  int sb_min = 300;
  int sb_max = 700;
  int sb_lead_min[2] = '{0, 0};
  int sb_lead_max[2] = '{0, 0};
  int sb_ahead[2] = '{0, 0};
  logic [1:0] sb_out = 2'b00;
  logic [1:0] sb_on_wire = 2'b00;
  int sb_timer[2];
  int sb_lead[2];
  logic [MSG_W-1:0] sb_msg[2];
  int ops_sent[2][16];

  assign sbd_pwr_ready  = ~sb_busy & {sb_ahead[1] == 0, sb_ahead[0] == 0};
  assign sbd_pwr_valid  = {sb_out[0], sb_out[1]};
  assign sbd_pwr_msg[1] = sb_msg[0];
  assign sbd_pwr_msg[0] = sb_msg[1];

  always @(posedge aclk) begin
    for (int d = 0; d < 2; d++) begin
      sb_req_start[d] <= 1'b0;
      if (!sb_busy[d] && pwr_sbd_valid[d] && sb_ahead[d] > 0) begin
        sb_ahead[d] <= sb_ahead[d] - 1;
      end else if (!sb_busy[d] && pwr_sbd_valid[d]) begin
        sb_busy[d]    <= 1'b1;
        sb_on_wire[d] <= 1'b0;
        sb_msg[d]     <= pwr_sbd_msg[d];
        sb_lead[d]    <= sb_lead_min[d] + int'($urandom_range(0, sb_lead_max[d] - sb_lead_min[d]));
        sb_timer[d]   <= sb_min + int'($urandom_range(0, sb_max - sb_min));
        ops_sent[d][pwr_sbd_msg[d][MSG_W-3-:4]]++;
        if (verbose)
          $display(
              "%0t sideband %s sends op %0h target %0d",
              $time,
              d ? "B" : "A",
              pwr_sbd_msg[d][MSG_W-1-:6],
              pwr_sbd_msg[d][1:0]
          );
      end else if (sb_busy[d] && !sb_on_wire[d]) begin
        if (sb_lead[d] == 0) begin
          sb_on_wire[d]   <= 1'b1;
          sb_req_start[d] <= (sb_msg[d][MSG_W-1-:6] == OP_REQ);
        end else begin
          sb_lead[d] <= sb_lead[d] - 1;
        end
      end else if (sb_busy[d] && !sb_out[d]) begin
        if (sb_timer[d] == 0) sb_out[d] <= 1'b1;
        else sb_timer[d] <= sb_timer[d] - 1;
      end else if (sb_out[d] && pwr_sbd_ready[d?0 : 1]) begin
        sb_out[d]  <= 1'b0;
        sb_busy[d] <= 1'b0;
      end
    end
  end

  // LINK_DOWN of a die that went DOWN on its own reaches the partner's
  // cd_trn and cd_pwr together, as a sideband frame would
  int down_seen[2] = '{0, 0};
  int down_timer[2] = '{0, 0};

  always @(posedge aclk) begin
    for (int d = 0; d < 2; d++) begin
      link_down_rx[1-d] <= 1'b0;
      if (down_timer[d] > 0) begin
        down_timer[d] <= down_timer[d] - 1;
        if (down_timer[d] == 1) link_down_rx[1-d] <= 1'b1;
      end else if (downs[d] != down_seen[d]) begin
        down_seen[d]  <= down_seen[d] + 1;
        down_timer[d] <= sb_min + int'($urandom_range(0, sb_max - sb_min));
      end
    end
  end

  // Port checks, sampled as the port logic samples them. A die leaving OFF
  // must not open its ports before its link is ACTIVE, because a request
  // taken then is answered with SLVERR. After a reset of the link domain
  // alone the ports are open in the first cycle.
  bit check_off_ports = 1'b0;
  bit [1:0] check_first_open = 2'b00;
  bit [1:0] off_watch = 2'b00;
  bit [1:0] prev_lrst_n = 2'b00;
  int open_run[2] = '{0, 0};
  int early_open[2] = '{0, 0};
  int early_taken[2] = '{0, 0};
  int first_checked[2] = '{0, 0};

  always @(posedge lclk) begin
    logic lrst_n;
    logic block;
    logic valid;
    logic pwr_en;
    for (int d = 0; d < 2; d++) begin
      lrst_n = d ? u_die_b.lrst_n : u_die_a.lrst_n;
      block  = d ? u_die_b.pwr_port_block : u_die_a.pwr_port_block;
      valid  = d ? u_die_b.port_pwr_valid : u_die_a.port_pwr_valid;
      pwr_en = d ? u_die_b.link_pwr_en : u_die_a.link_pwr_en;
      if (!pwr_en) begin
        off_watch[d] = 1'b1;
        open_run[d]  = 0;
      end else if (trn_state[d] == T_ACTIVE) begin
        off_watch[d] = 1'b0;
      end
      if (check_off_ports && off_watch[d] && lrst_n && !block) begin
        if (open_run[d] == 0) begin
          $display("ERROR %0t die %0d ports open after OFF with the link down", $time, d);
          errors++;
        end
        open_run[d]++;
        early_open[d]++;
        if (valid) early_taken[d]++;
      end
      if (check_first_open[d] && lrst_n && !prev_lrst_n[d]) begin
        first_checked[d]++;
        if (block) begin
          $display("ERROR %0t die %0d ports closed in the first cycle after a link-domain reset",
                   $time, d);
          errors++;
        end
      end
      prev_lrst_n[d] = lrst_n;
    end
  end

  // Random traffic
  always @(posedge lclk) begin
    for (int d = 0; d < 2; d++) begin
      work_in[d] <= work_kick[d] ||
          (work_pml[d] > 0) && (int'($urandom_range(0, 999)) < work_pml[d]);
    end
  end

  // Q-Channel protocol, from the SoC side
  typedef enum int {
    Q_RUN,
    Q_REQUEST,
    Q_STOPPED,
    Q_EXIT,
    Q_DENIED
  } q_phase_t;
  q_phase_t q_phase[2];
  int errors = 0;
  int cycle = 0;
  int both_asleep_at = 0;
  bit verbose = 0;

  always @(posedge aclk) begin
    cycle++;

    // First cycle of the current run in which both dies report SLEEP or OFF
    if (u_die_a.pwr_reg_pstate[1] && u_die_b.pwr_reg_pstate[1]) begin
      if (both_asleep_at == 0) both_asleep_at = cycle;
    end else begin
      both_asleep_at = 0;
    end

    if (cycle > WATCHDOG_ACLK) begin
      $display("ERROR watchdog: %0d aclk cycles", cycle);
      final_report();
    end
    for (int d = 0; d < 2; d++) begin
      if (tb_rst_n && arst_in_n[d]) begin
        if (!qacceptn[d] && qdeny[d]) begin
          $display("ERROR die %0d QACCEPTn and QDENY both asserted", d);
          errors++;
        end
        case (q_phase[d])
          Q_RUN: begin
            if (!qacceptn[d] || qdeny[d]) begin
              $display("ERROR die %0d Q-Channel response without a request", d);
              errors++;
            end
          end
          Q_STOPPED: begin
            if (qacceptn[d] || qdeny[d]) begin
              $display("ERROR die %0d left Q_STOPPED before QREQn rose", d);
              errors++;
            end
          end
          Q_EXIT: begin
            if (qdeny[d]) begin
              $display("ERROR die %0d QDENY during exit", d);
              errors++;
            end
          end
          Q_DENIED: begin
            if (!qacceptn[d]) begin
              $display("ERROR die %0d accepted after denying", d);
              errors++;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  task automatic wait_aclk(int n);
    repeat (n) @(posedge aclk);
  endtask

  task automatic wait_lclk(int n);
    repeat (n) @(posedge lclk);
  endtask

  // Lower QREQn and wait for the answer. expected: 1 accept, 0 deny, -1 either.
  task automatic q_enter(int d, int expected, output bit accepted);
    int waited = 0;
    @(negedge aclk);
    qreqn[d]   = 1'b0;
    q_phase[d] = Q_REQUEST;
    while (qacceptn[d] && !qdeny[d]) begin
      @(negedge aclk);
      waited++;
      if (waited > 20000) begin
        $display("ERROR die %0d no Q-Channel answer", d);
        errors++;
        break;
      end
    end
    accepted   = !qacceptn[d];
    q_phase[d] = accepted ? Q_STOPPED : Q_DENIED;
    if (verbose)
      $display(
          "%0t die %0d request %s after %0d aclk",
          $time,
          d,
          accepted ? "accepted" : "denied",
          waited
      );
    if (expected >= 0 && accepted != expected[0]) begin
      $display("ERROR die %0d request %s, expected %s", d, accepted ? "accepted" : "denied",
               expected ? "accept" : "deny");
      errors++;
    end
    if (!accepted) begin
      // QDENY holds until QREQn rises
      @(negedge aclk);
      qreqn[d] = 1'b1;
      while (qdeny[d]) @(negedge aclk);
      q_phase[d] = Q_RUN;
    end
  endtask

  task automatic q_leave(int d);
    int waited = 0;
    @(negedge aclk);
    qreqn[d]   = 1'b1;
    q_phase[d] = Q_EXIT;
    while (!qacceptn[d]) begin
      @(negedge aclk);
      waited++;
      if (waited > 20000) begin
        $display("ERROR die %0d QACCEPTn never rose", d);
        errors++;
        break;
      end
    end
    q_phase[d] = Q_RUN;
  endtask

  // One request at die d
  task automatic kick_work(int d);
    @(negedge lclk);
    work_kick[d] = 1'b1;
    @(negedge lclk);
    work_kick[d] = 1'b0;
  endtask

  function automatic bit link_up();
    return trn_state[0] == T_ACTIVE && trn_state[1] == T_ACTIVE;
  endfunction

  task automatic wait_link_up(string why);
    int waited = 0;
    while (!link_up()) begin
      @(posedge lclk);
      waited++;
      if (waited > UP_LIMIT_LCLK) begin
        $display("ERROR link not up %s", why);
        errors++;
        break;
      end
    end
  endtask

  task automatic bring_up();
    train_go = 2'b11;
    wait_link_up("after bring-up");
    train_go = 2'b00;
  endtask

  // Wait until every request so far has completed on both dies
  task automatic wait_drained(int limit);
    int waited = 0;
    while (u_die_a.generated != u_die_a.done + u_die_a.lost ||
           u_die_b.generated != u_die_b.done + u_die_b.lost ||
           u_die_a.ack_owed || u_die_b.ack_owed || u_die_a.rx_count != 0 ||
           u_die_b.rx_count != 0) begin
      @(posedge lclk);
      waited++;
      if (waited > limit) begin
        $display("ERROR traffic not drained: A %0d/%0d B %0d/%0d", u_die_a.done, u_die_a.generated,
                 u_die_b.done, u_die_b.generated);
        $display("  handshake states %0d/%0d, ports closed %0d/%0d, jobs %0d/%0d",
                 u_die_a.u_pwr.u_qch.qch_state, u_die_b.u_pwr.u_qch.qch_state,
                 u_die_a.pwr_port_block, u_die_b.pwr_port_block, u_die_a.job_stage,
                 u_die_b.job_stage);
        $display("  job counts %0d/%0d, clock enables %0d/%0d, link %0d/%0d", u_die_a.job_count,
                 u_die_b.job_count, u_die_a.pwr_core_clk_en, u_die_b.pwr_core_clk_en, trn_state[0],
                 trn_state[1]);
        errors++;
        break;
      end
    end
  endtask

  // Both dies asleep: clock gated, lanes in P2 (P3 and unpowered for OFF)
  task automatic check_asleep(int d, bit off);
    int waited = 0;
    logic [1:0] code = off ? 2'd3 : 2'd2;
    bit ok = 1'b0;
    while (!ok && waited < ASLEEP_LIMIT_ACLK) begin
      @(posedge aclk);
      waited++;
      ok = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        if (d == 0 && u_die_a.phy_pwr_ack[2*l+:2] != code) ok = 1'b0;
        if (d == 1 && u_die_b.phy_pwr_ack[2*l+:2] != code) ok = 1'b0;
      end
      if (d == 0 && (u_die_a.pwr_core_clk_en && !off)) ok = 1'b0;
      if (d == 1 && (u_die_b.pwr_core_clk_en && !off)) ok = 1'b0;
      if (off && (d == 0 ? u_die_a.link_pwr_en : u_die_b.link_pwr_en)) ok = 1'b0;
      if (off && !(d == 0 ? u_die_a.lnk_in_reset : u_die_b.lnk_in_reset)) ok = 1'b0;
    end
    if (!ok) begin
      $display("ERROR die %0d not in %s", d, off ? "OFF" : "SLEEP");
      errors++;
    end
  endtask

  // Hold the sleep for a while and check that nothing wakes
  task automatic hold_asleep(bit off, int cycles);
    repeat (cycles) begin
      @(posedge aclk);
      if (u_die_a.pwr_core_clk_en && !off || u_die_b.pwr_core_clk_en && !off ||
          off && (u_die_a.link_pwr_en || u_die_b.link_pwr_en)) begin
        $display("ERROR woke without a cause");
        errors++;
        break;
      end
    end
  endtask

  // One SLEEP or OFF round trip started by die d, with its checks
  task automatic sleep_round(int d, bit off, int hold);
    bit accepted;
    int resumes_before[2];
    int reinits_before[2];
    resumes_before[0] = u_die_a.resumes;
    resumes_before[1] = u_die_b.resumes;
    reinits_before[0] = u_die_a.reinits;
    reinits_before[1] = u_die_b.reinits;
    cfg_qstate[d] = off ? 2'd3 : 2'd2;
    q_enter(d, 1, accepted);
    if (!accepted) return;
    check_asleep(0, off);
    check_asleep(1, off);
    wait_aclk(6);
    if (u_die_a.pwr_reg_pstate != (off ? 2'd3 : 2'd2) ||
        u_die_b.pwr_reg_pstate != (off ? 2'd3 : 2'd2)) begin
      $display("ERROR power state %0d/%0d in %s", u_die_a.pwr_reg_pstate, u_die_b.pwr_reg_pstate,
               off ? "OFF" : "SLEEP");
      errors++;
    end
    hold_asleep(off, hold);
    q_leave(d);
    wait_link_up("after wake");
    for (int i = 0; i < 2; i++) begin
      int resumed = (i == 0 ? u_die_a.resumes : u_die_b.resumes) - resumes_before[i];
      int reinit = (i == 0 ? u_die_a.reinits : u_die_b.reinits) - reinits_before[i];
      if (off ? (reinit != 1 || resumed != 0) : (resumed != 1 || reinit != 0)) begin
        $display("ERROR die %0d woke with %0d resumes and %0d reinitialisations from %s", i,
                 resumed, reinit, off ? "OFF" : "SLEEP");
        errors++;
      end
    end
  endtask

  task automatic ports_reopen(string why);
    int waited = 0;
    while (u_die_a.pwr_port_block || u_die_b.pwr_port_block) begin
      @(posedge aclk);
      waited++;
      if (waited > ASLEEP_LIMIT_ACLK) begin
        $display("ERROR ports still closed %s", why);
        errors++;
        break;
      end
    end
  endtask

  // SoC policy: a die stopped by its own request leaves on QACTIVE
  bit [1:0] auto_exit = 2'b00;
  always @(posedge aclk) begin
    for (int d = 0; d < 2; d++) begin
      if (auto_exit[d] && q_phase[d] == Q_STOPPED && qactive[d]) begin
        fork
          automatic int dd = d;
          q_leave(dd);
        join_none
      end
    end
  end

  // Answer time of die A's requests, counted in aclk edges from the first
  // bit of PWR_REQ on the wire, which follows the start pulse by one cycle
  localparam int DENY_SLACK = 3;
  localparam int ANSWER_MARGIN = 4;
  int a_edge = 0;
  int wire_edge = -1;
  int answer_edge = -1;
  int deny_edge = -1;
  int accept_edge = -1;
  logic [5:0] answer_op;
  logic prev_qdeny = 1'b0;
  logic prev_qacceptn = 1'b1;

  always @(posedge aclk) begin
    a_edge++;
    if (sb_req_start[0] && wire_edge < 0) wire_edge = a_edge + 1;
    if (sbd_pwr_valid[0] && pwr_sbd_ready[0] && answer_edge < 0 &&
        (sbd_pwr_msg[0][MSG_W-1-:6] == OP_ACCEPT || sbd_pwr_msg[0][MSG_W-1-:6] == OP_DENY)) begin
      answer_edge = a_edge;
      answer_op   = sbd_pwr_msg[0][MSG_W-1-:6];
    end
    if (qdeny[0] && !prev_qdeny && deny_edge < 0) deny_edge = a_edge;
    if (!qacceptn[0] && prev_qacceptn && accept_edge < 0) accept_edge = a_edge;
    prev_qdeny    = qdeny[0];
    prev_qacceptn = qacceptn[0];
  end

  // Width policy bench, started by the wpol case only
  tb_cd_pwr_wpol u_wpol (
      .lclk(lclk),
      .aclk(aclk)
  );

  // Tests
  string test_name = "standby";
  int seed = 1;

  task automatic test_standby();
    int timers[4] = '{4, 8, 20, 40};
    for (int round = 0; round < 12; round++) begin
      // The idle time changes only while STANDBY is disabled. The clear
      // takes two cycles through its synchronizer and an entry already
      // decided one more, so we wait eight before the change.
      logic [1:0] enabled = cfg_standby_en;
      @(negedge lclk);
      cfg_standby_en = 2'b00;
      wait_lclk(8);
      @(negedge lclk);
      cfg_idle_timer[0] = 16'(timers[$urandom_range(0, 3)]);
      cfg_idle_timer[1] = 16'(timers[$urandom_range(0, 3)]);
      wait_lclk(2);
      @(negedge lclk);
      cfg_standby_en = enabled;
      phy_wake = int'($urandom_range(8, 40));
      work_pml[0] = int'($urandom_range(20, 80));
      work_pml[1] = int'($urandom_range(0, 40));
      wait_lclk(int'($urandom_range(200, 600)));
      work_pml = '{0, 0};
      wait_lclk(int'($urandom_range(300, 1500)));
      @(negedge lclk);
      if (round == 5) cfg_standby_en = 2'b01;
      if (round == 7) cfg_standby_en = 2'b11;
      if (round == 9) begin
        // Link-domain reset of die B in mid-traffic, then train again
        work_pml = '{50, 50};
        wait_lclk(100);
        @(negedge lclk);
        lrst_in_n[1] = 1'b0;
        wait_lclk(20);
        @(negedge lclk);
        lrst_in_n[1] = 1'b1;
        wait_lclk(50);
        bring_up();
      end
    end
  endtask

  task automatic test_sleep(bit off);
    for (int round = 0; round < 4; round++) begin
      work_pml = '{40, 40};
      wait_lclk(3000);
      work_pml = '{0, 0};
      wait_drained(20000);
      sleep_round(round % 2, off, int'($urandom_range(100, 2000)));
    end
  endtask

  task automatic test_deny();
    bit accepted;
    int req_before;

    // Partner's output port stalled: it must refuse
    wait_drained(20000);
    sink_stall[1] = 1'b1;
    q_enter(0, 0, accepted);
    ports_reopen("after a partner denial");
    if (ops_sent[1][OP_DENY[3:0]] == 0) begin
      $display("ERROR partner never sent PWR_DENY");
      errors++;
    end
    sink_stall[1] = 1'b0;

    // Own output port stalled: time out without asking
    req_before = ops_sent[0][OP_REQ[3:0]];
    cfg_qaccept_to[0] = 16'd300;
    sink_stall[0] = 1'b1;
    q_enter(0, 0, accepted);
    ports_reopen("after a local time-out");
    if (ops_sent[0][OP_REQ[3:0]] != req_before) begin
      $display("ERROR PWR_REQ sent while not quiet");
      errors++;
    end
    sink_stall[0] = 1'b0;
    cfg_qaccept_to[0] = 16'd1024;

    // Both ask at once: neither may end up half asleep
    wait_aclk(200);
    fork
      q_enter(0, -1, accepted);
      q_enter(1, -1, accepted);
    join
    if (q_phase[0] == Q_STOPPED) q_leave(0);
    if (q_phase[1] == Q_STOPPED) q_leave(1);
    wait_link_up("after crossing requests");
    ports_reopen("after crossing requests");

    // And then a clean round trip
    sleep_round(0, 1'b0, 500);
  endtask

  task automatic test_timeout();
    bit accepted;
    int abort_before = ops_sent[0][OP_ABORT[3:0]];
    sb_min = 600;
    sb_max = 700;
    cfg_qaccept_to[0] = 16'd400;
    q_enter(0, 0, accepted);
    wait_aclk(3000);
    if (ops_sent[0][OP_ABORT[3:0]] == abort_before) begin
      $display("ERROR no PWR_ABORT after a time-out");
      errors++;
    end
    ports_reopen("after a time-out");
    if (!u_die_b.pwr_core_clk_en || !link_up()) begin
      $display("ERROR partner left asleep after an abort");
      errors++;
    end
    sb_min = 100;
    sb_max = 300;
    cfg_qaccept_to[0] = 16'd1024;
    work_pml = '{30, 30};
    wait_lclk(2000);
    work_pml = '{0, 0};
    wait_drained(20000);
    sleep_round(0, 1'b0, 500);
  endtask

  // Work keeps arriving on both dies around random requests (DR-7)
  task automatic test_work();
    bit accepted;
    auto_exit = 2'b11;
    for (int round = 0; round < 8; round++) begin
      int d = round % 2;
      work_pml = '{int'($urandom_range(0, 10)), int'($urandom_range(0, 10))};
      wait_lclk(int'($urandom_range(500, 3000)));
      cfg_qstate[d] = (round % 3 == 2) ? 2'd3 : 2'd2;
      q_enter(d, -1, accepted);
      if (accepted) begin
        wait_aclk(int'($urandom_range(50, 1500)));
        if (q_phase[d] == Q_STOPPED) q_leave(d);
        while (q_phase[d] != Q_RUN) @(posedge aclk);
      end
      wait_link_up("after a request under traffic");
    end
    work_pml  = '{0, 0};
    auto_exit = 2'b00;
  endtask

  // The partner's new work wakes the link through the initiator's QACTIVE
  task automatic test_wake_remote();
    bit accepted;
    auto_exit = 2'b11;
    for (int round = 0; round < 4; round++) begin
      int d = round % 2;
      wait_drained(20000);
      cfg_qstate[d] = (round == 3) ? 2'd3 : 2'd2;
      q_enter(d, 1, accepted);
      check_asleep(1 - d, round == 3);
      wait_aclk(int'($urandom_range(100, 800)));
      kick_work(1 - d);
      wait_link_up("after a remote wake");
      if (q_phase[d] != Q_RUN) begin
        $display("ERROR initiator not back in Q_RUN after a remote wake");
        errors++;
      end
    end
    auto_exit = 2'b00;
  endtask

  // QREQn rises at the initiator while new work reaches the partner, within
  // a few aclk cycles of each other, so both WAKE messages cross
  task automatic test_wake_both();
    bit accepted;
    for (int round = 0; round < 6; round++) begin
      int d = round % 2;
      int skew = int'($urandom_range(0, 4)) - 2;
      wait_drained(20000);
      cfg_qstate[d] = (round == 4) ? 2'd3 : 2'd2;
      q_enter(d, 1, accepted);
      check_asleep(1 - d, round == 4);
      wait_aclk(int'($urandom_range(100, 800)));
      fork
        begin
          if (skew > 0) wait_aclk(skew);
          q_leave(d);
        end
        begin
          if (skew < 0) wait_aclk(-skew);
          kick_work(1 - d);
        end
      join
      wait_link_up("after both woke");
    end
  endtask

  // PWR_REQ waits behind other sideband frames, then behind ACKs and the
  // quiet time. The partner's answer arrives either well inside QACCEPT,
  // counted from the first bit of PWR_REQ on the wire, or well after it.
  task automatic test_qaccept_time();
    bit accepted;
    int qaccept = 1100;
    int checked_accept = 0;
    int checked_deny = 0;
    for (int round = 0; round < 8; round++) begin
      bit late = round % 2 == 1;
      int answer;
      wait_drained(20000);
      ports_reopen("before a timed request");
      cfg_qaccept_to[0] = 16'(qaccept);
      cfg_qstate[0] = 2'd2;
      sb_lead_min[0] = 200;
      sb_lead_max[0] = 384;
      sb_min = late ? qaccept + 300 : 280;
      sb_max = late ? qaccept + 400 : 300;
      sb_ahead[0] = int'($urandom_range(300, 1500));
      wire_edge = -1;
      answer_edge = -1;
      deny_edge = -1;
      accept_edge = -1;
      q_enter(0, -1, accepted);
      wait_aclk(2);
      if (wire_edge < 0) begin
        $display("ERROR round %0d: answered before PWR_REQ went on the wire", round);
        errors++;
      end else begin
        // Reference: the request is accepted if PWR_ACCEPT arrived inside
        // the answer time, and denied QACCEPT cycles after the first bit
        // if nothing arrived by then
        answer = (answer_edge < 0) ? -1 : answer_edge - wire_edge;
        if (answer >= 0 && answer <= qaccept - ANSWER_MARGIN && answer_op == OP_ACCEPT) begin
          if (!accepted) begin
            $display(
                "ERROR round %0d: PWR_ACCEPT %0d cycles after PWR_REQ, QACCEPT %0d, denied %0d cycles after",
                round, answer, qaccept, deny_edge - wire_edge);
            errors++;
          end
          checked_accept++;
        end else if (answer < 0 || answer >= qaccept + ANSWER_MARGIN) begin
          if (accepted) begin
            $display("ERROR round %0d: accepted with no answer inside QACCEPT", round);
            errors++;
          end else if (deny_edge - wire_edge < qaccept ||
                       deny_edge - wire_edge > qaccept + DENY_SLACK) begin
            $display(
                "ERROR round %0d: QDENY %0d cycles after PWR_REQ went on the wire, QACCEPT %0d",
                round, deny_edge - wire_edge, qaccept);
            errors++;
          end
          checked_deny++;
        end
        if (verbose)
          $display(
              "round %0d: answer %0d, deny %0d, accept %0d cycles after the first bit",
              round,
              answer,
              deny_edge - wire_edge,
              accept_edge - wire_edge
          );
      end
      if (accepted) q_leave(0);
      sb_lead_min[0] = 0;
      sb_lead_max[0] = 0;
      sb_min = 100;
      sb_max = 300;
      wait_aclk(4000);
      wait_link_up("after a timed request");
    end
    $display("timed requests: %0d accepts and %0d denies checked", checked_accept, checked_deny);
    if (checked_accept < 2 || checked_deny < 2) begin
      $display("ERROR timed requests did not reach both cases");
      errors++;
    end
    cfg_qaccept_to[0] = 16'd1024;
  endtask

  task automatic test_random();
    bit accepted;
    auto_exit = 2'b11;
    for (int round = 0; round < 10; round++) begin
      int d = int'($urandom_range(0, 1));
      work_pml = '{int'($urandom_range(0, 10)), int'($urandom_range(0, 10))};
      sink_stall = ($urandom_range(0, 5) == 0) ? 2'b10 : 2'b00;
      cfg_qstate[d] = ($urandom_range(0, 2) == 0) ? 2'd3 : 2'd2;
      wait_lclk(int'($urandom_range(500, 4000)));
      q_enter(d, -1, accepted);
      if (accepted) begin
        wait_aclk(int'($urandom_range(50, 1500)));
        if (q_phase[d] == Q_STOPPED) q_leave(d);
        while (q_phase[d] != Q_RUN) @(posedge aclk);
      end
      sink_stall = 2'b00;
      wait_link_up("in the random test");
      if (round == 6) begin
        @(negedge lclk);
        lrst_in_n[0] = 1'b0;
        wait_lclk(30);
        @(negedge lclk);
        lrst_in_n[0] = 1'b1;
        wait_lclk(50);
        bring_up();
      end
    end
    work_pml  = '{0, 0};
    auto_exit = 2'b00;
  endtask

  // RETRAIN on either die at a random point of a SLEEP handshake. A die that
  // is not committed ends the handshake with a deny, and a committed die's
  // retrain waits for the wake. Committed is the partner from ST_COMMIT and
  // the initiator from ST_ENTER. A die still in ST_RUN has not joined the
  // handshake, so its retrain runs at once and either answer may follow.
  localparam int QCH_COMMIT = 4;
  localparam int QCH_ENTER = 5;
  localparam int QCH_EXIT = 10;

  function automatic int qch_state(int d);
    return d == 0 ? int'(u_die_a.u_pwr.u_qch.qch_state) : int'(u_die_b.u_pwr.u_qch.qch_state);
  endfunction

  function automatic bit committed(int d, int initiator);
    return qch_state(d) >= (d == initiator ? QCH_ENTER : QCH_COMMIT);
  endfunction

  function automatic int retrains(int d);
    return d == 0 ? u_die_a.retrains : u_die_b.retrains;
  endfunction

  task automatic test_retrain();
    int outcomes[2] = '{0, 0};
    int held_rounds = 0;
    int open_rounds = 0;
    for (int round = 0; round < 24; round++) begin
      int d = round % 2;
      int w = (round / 2) % 2;
      int offset = int'($urandom_range(0, 1000));
      int state = 0;
      int written = 0;
      int retrains_before = retrains(w);
      bit accepted;
      bit landed = 0;
      bit held = 0;
      bit open = 0;
      wait_lclk(int'($urandom_range(300, 1500)));
      fork
        q_enter(d, -1, accepted);
        begin
          wait_aclk(offset);
          if (!qreqn[d] && qacceptn[d] && !qdeny[d]) begin
            landed = 1;
            state  = qch_state(w);
            held   = committed(w, d);
            @(negedge lclk);
            retrain_go[w] = 1'b1;
            written = cycle;
            @(negedge lclk);
            retrain_go[w] = 1'b0;
            wait_aclk(4);
            open = !held && state != 0 && !committed(w, d);
          end
        end
      join
      outcomes[accepted]++;
      if (held) held_rounds++;
      if (open) open_rounds++;
      if (verbose)
        $display(
            "%0t retrain round %0d: initiator %0d writer %0d offset %0d state %0d %s",
            $time,
            round,
            d,
            w,
            offset,
            state,
            accepted ? "accepted" : "denied"
        );
      if (held && !accepted) begin
        $display("ERROR round %0d: denied after a retrain on committed die %0d", round, w);
        errors++;
      end
      if (open && accepted) begin
        $display("ERROR round %0d: accepted after a retrain on uncommitted die %0d (state %0d)",
                 round, w, state);
        errors++;
      end
      if (accepted) begin
        int waited = 0;
        check_asleep(0, 1'b0);
        check_asleep(1, 1'b0);
        while (both_asleep_at == 0 && waited < ASLEEP_LIMIT_ACLK) begin
          @(posedge aclk);
          waited++;
        end
        if (both_asleep_at == 0) begin
          $display("ERROR round %0d: the dies never both reported SLEEP", round);
          errors++;
        end

        // The bound runs from the retrain request to the later SLEEP report.
        // A die still in ST_RUN retrains at once, and an accept then takes a
        // whole handshake after the retrain, which QACCEPT does not bound.
        if (landed && state != 0 && both_asleep_at - written > int'(cfg_qaccept_to[d])) begin
          $display("ERROR round %0d: both asleep %0d aclk cycles after the retrain, QACCEPT %0d",
                   round, both_asleep_at - written, cfg_qaccept_to[d]);
          errors++;
        end
        if (landed && state == 0 && retrains(w) != retrains_before + 1) begin
          $display("ERROR round %0d: die %0d retrained %0d times before an accepted entry", round,
                   w, retrains(w) - retrains_before);
          errors++;
        end
        if (held && retrains(w) != retrains_before) begin
          $display("ERROR round %0d: committed die %0d retrained before the wake", round, w);
          errors++;
        end
        wait_aclk(int'($urandom_range(50, 500)));
        q_leave(d);
      end
      wait_link_up("after the handshake");
      ports_reopen("after the handshake");
      if (landed && !accepted && retrains(w) != retrains_before + 1) begin
        $display("ERROR round %0d: die %0d retrained %0d times after a deny", round, w, retrains(w
                 ) - retrains_before);
        errors++;
      end
    end
    $display("retrain: %0d accepted, %0d denied, %0d writes on a committed die, %0d before",
             outcomes[1], outcomes[0], held_rounds, open_rounds);
    if (outcomes[0] == 0 || outcomes[1] == 0 || held_rounds == 0 || open_rounds == 0) begin
      $display("ERROR retrain: a case was never reached");
      errors++;
    end
  endtask

  // A request waits at a port through OFF, at the initiator or at the
  // partner, presented before QREQn rises or just after it. Neither die may
  // open its ports before its link is ACTIVE again. A reset of one link
  // domain alone follows, once while awake and once while it sleeps as the
  // initiator, and after each the ports are open in the first cycle.
  task automatic test_off_exit();
    bit accepted;
    check_off_ports = 1'b1;
    for (int round = 0; round < 4; round++) begin
      int d = round % 2;
      int holder = (round == 0 || round == 3) ? d : 1 - d;
      bit late = round >= 2;
      int taken_before = early_taken[0] + early_taken[1];
      work_pml = '{30, 30};
      wait_lclk(1500);
      work_pml = '{0, 0};
      wait_drained(20000);
      cfg_qstate[d] = 2'd3;
      q_enter(d, 1, accepted);
      if (!accepted) continue;
      check_asleep(0, 1'b1);
      check_asleep(1, 1'b1);
      wait_lclk(3000);
      if (!late) begin
        kick_work(holder);
        wait_aclk(int'($urandom_range(20, 200)));
        q_leave(d);
      end else begin
        fork
          q_leave(d);
          begin
            wait_aclk(int'($urandom_range(1, 8)));
            kick_work(holder);
          end
        join
      end
      wait_link_up("after OFF");
      wait_drained(20000);
      if (verbose)
        $display("off_exit round %0d: initiator %0d, request at %0d, %0d taken early", round, d,
                 holder, early_taken[0] + early_taken[1] - taken_before);
    end
    check_off_ports = 1'b0;
    $display("off_exit: %0d cycles with ports open too early, %0d requests taken in them",
             early_open[0] + early_open[1], early_taken[0] + early_taken[1]);

    wait_drained(20000);
    ports_reopen("before a link-domain reset");
    check_first_open = 2'b10;
    @(negedge lclk);
    lrst_in_n[1] = 1'b0;
    wait_lclk(20);
    @(negedge lclk);
    lrst_in_n[1] = 1'b1;
    wait_lclk(50);
    check_first_open = 2'b00;
    bring_up();

    cfg_qstate[0] = 2'd2;
    q_enter(0, 1, accepted);
    check_asleep(0, 1'b0);
    check_first_open = 2'b01;
    @(negedge lclk);
    lrst_in_n[0] = 1'b0;
    wait_lclk(20);
    @(negedge lclk);
    lrst_in_n[0] = 1'b1;
    wait_lclk(50);
    check_first_open = 2'b00;
    q_leave(0);
    wait_aclk(500);
    bring_up();
    if (first_checked[0] != 1 || first_checked[1] != 1) begin
      $display("ERROR first cycles after the link-domain resets checked %0d and %0d times",
               first_checked[0], first_checked[1]);
      errors++;
    end

    // A link reset of one lclk cycle must still reach the aclk side. The
    // five pulses start one lclk cycle apart against aclk.
    for (int phase = 0; phase < 5; phase++) begin
      int seen = 0;
      int checked = first_checked[1];
      wait_aclk(1);
      wait_lclk(phase);
      check_first_open = 2'b10;
      @(negedge lclk);
      lrst_in_n[1] = 1'b0;
      @(negedge lclk);
      lrst_in_n[1] = 1'b1;
      repeat (50) begin
        @(posedge aclk);
        if (u_die_b.lnk_in_reset) seen++;
      end
      check_first_open = 2'b00;
      if (seen == 0) begin
        $display("ERROR one-cycle link reset %0d of die 1 never reached aclk", phase);
        errors++;
      end
      if (first_checked[1] != checked + 1) begin
        $display("ERROR die 1 did not leave one-cycle link reset %0d within 50 aclk cycles",
                 phase);
        errors++;
      end
      bring_up();
    end
  endtask

  // DISABLE written on either die while both sleep, or on the wake while
  // the link retrains. The link goes DOWN, and both dies must reopen their
  // ports so that new requests are answered with SLVERR. TRAIN, which also
  // clears DISABLE, then brings the link back.
  task automatic test_sleep_disable();
    bit accepted;
    for (int round = 0; round < 6; round++) begin
      int d = round % 2;
      int w = (round / 2) % 2;
      bit on_wake = round >= 4;
      work_pml = '{30, 30};
      wait_lclk(1500);
      work_pml = '{0, 0};
      wait_drained(20000);
      cfg_qstate[d] = 2'd2;
      q_enter(d, 1, accepted);
      if (!accepted) continue;
      check_asleep(0, 1'b0);
      check_asleep(1, 1'b0);
      if (!on_wake) begin
        wait_aclk(int'($urandom_range(50, 300)));
        disable_in[w] = 1'b1;
      end
      wait_aclk(int'($urandom_range(100, 500)));
      fork
        q_leave(d);
        if (on_wake) begin
          while (qch_state(w) < QCH_EXIT) @(posedge aclk);
          wait_aclk(int'($urandom_range(0, 20)));
          disable_in[w] = 1'b1;
        end
      join
      ports_reopen("after DISABLE around SLEEP");
      if (trn_state[w] != T_DOWN) begin
        $display("ERROR round %0d: die %0d not DOWN after DISABLE (state %0d)", round, w,
                 trn_state[w]);
        errors++;
      end
      if (verbose)
        $display("sleep_disable round %0d: initiator %0d, DISABLE on %0d %s", round, d, w,
                 on_wake ? string'("on the wake") : string'("in SLEEP"));
      wait_aclk(200);
      disable_in = 2'b00;
      bring_up();
    end
  endtask

  // New work at the initiator's ports while the SoC has stopped its lclk,
  // in SLEEP and in OFF. QACTIVE must rise within a few aclk cycles so that
  // the SoC lets the die out, and the request then completes.
  localparam int WORK_QACTIVE_ACLK = 8;

  task automatic test_lclk_stop();
    bit accepted;
    for (int round = 0; round < 4; round++) begin
      int d = round % 2;
      bit off = round >= 2;
      int waited = 0;
      work_pml = '{30, 30};
      wait_lclk(1500);
      work_pml = '{0, 0};
      wait_drained(20000);
      cfg_qstate[d] = off ? 2'd3 : 2'd2;
      q_enter(d, 1, accepted);
      if (!accepted) continue;
      check_asleep(0, off);
      check_asleep(1, off);
      wait_lclk(3000);
      cfg_qactive_idle[d] = 16'd64;
      @(negedge lclk);
      lclk_run[d] = 1'b0;
      wait_aclk(400);
      if (qactive[d]) begin
        $display("ERROR round %0d: die %0d QACTIVE high in %s before any work", round, d,
                 off ? string'("OFF") : string'("SLEEP"));
        errors++;
      end

      kick_work(d);
      while (!qactive[d] && waited < 40000) begin
        @(posedge aclk);
        waited++;
      end
      if (waited > WORK_QACTIVE_ACLK) begin
        $display("ERROR round %0d: die %0d QACTIVE %s %0d aclk cycles after work in %s", round, d,
                 qactive[d] ? "rose" : "still low", waited,
                 off ? string'("OFF") : string'("SLEEP"));
        errors++;
      end else if (verbose) begin
        $display("lclk_stop round %0d: die %0d QACTIVE %0d aclk cycles after work in %s", round, d,
                 waited, off ? string'("OFF") : string'("SLEEP"));
      end

      // The SoC restarts the clock and lets the die out
      @(negedge lclk);
      lclk_run[d] = 1'b1;
      wait_lclk(4);
      q_leave(d);
      wait_link_up("after the wake on QACTIVE");
      wait_drained(20000);
      cfg_qactive_idle[d] = 16'd200;
    end
  endtask

  task automatic final_report();
    int total;
    total = errors + die_errors[0] + die_errors[1] + mon_errors[0] + mon_errors[1];
    $display("die A: %0d requests, %0d done, %0d lost; STANDBY %0d of %0d lclk; %0d wakes, max %0d",
             u_die_a.generated, u_die_a.done, u_die_a.lost, u_mon_a.standby_cycles,
             u_mon_a.standby_cycles + u_mon_a.active_cycles, u_mon_a.wakes, u_mon_a.wake_max);
    $display("die B: %0d requests, %0d done, %0d lost; STANDBY %0d of %0d lclk; %0d wakes, max %0d",
             u_die_b.generated, u_die_b.done, u_die_b.lost, u_mon_b.standby_cycles,
             u_mon_b.standby_cycles + u_mon_b.active_cycles, u_mon_b.wakes, u_mon_b.wake_max);
    $display("sleeps A %0d B %0d, resumes A %0d B %0d", u_die_a.sleeps, u_die_b.sleeps,
             u_die_a.resumes, u_die_b.resumes);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", total);
    $finish;
  endtask

  initial begin
    bit known = 1'b1;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("WAKE=%d", phy_wake));
    verbose = $test$plusargs("VERBOSE");
    void'($urandom(seed));
    for (int d = 0; d < 2; d++) begin
      cfg_qstate[d] = 2'd2;
      cfg_idle_timer[d] = 16'd16;
      cfg_qaccept_to[d] = 16'd1024;
      cfg_qactive_idle[d] = 16'd200;
      work_pml[d] = 0;
      q_phase[d] = Q_RUN;
    end
    sb_min = 100;
    sb_max = 300;

    // Reset
    wait_lclk(5);
    @(negedge lclk);
    tb_rst_n  = 1'b1;
    arst_in_n = 2'b11;
    wait_aclk(3);
    @(negedge lclk);
    lrst_in_n = 2'b11;
    wait_aclk(5);
    bring_up();

    case (test_name)
      "standby":      test_standby();
      "sleep":        test_sleep(1'b0);
      "off":          test_sleep(1'b1);
      "deny":         test_deny();
      "timeout":      test_timeout();
      "work":         test_work();
      "wake_remote":  test_wake_remote();
      "wake_both":    test_wake_both();
      "random":       test_random();
      "qaccept_time": test_qaccept_time();
      "retrain":      test_retrain();
      "off_exit":     test_off_exit();
      "sleep_disable": test_sleep_disable();
      "lclk_stop":    test_lclk_stop();
      "wpol": begin
        u_wpol.run();
        errors += u_wpol.errors;
      end
      "wpol_replay": begin
        u_wpol.run_replay();
        errors += u_wpol.errors;
      end
      "wpol_same_cycle": begin
        u_wpol.run_same_cycle();
        errors += u_wpol.errors;
      end
      "wpol_idle_edge": begin
        u_wpol.run_idle_edge();
        errors += u_wpol.errors;
      end
      "sleep_skew": begin
        phy_park_skew = 4;
        test_sleep(1'b0);
        test_sleep(1'b1);
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        known = 1'b0;
        errors++;
      end
    endcase

    // Drain: every request must complete
    if (known) begin
      work_pml = '{0, 0};
      if (q_phase[0] == Q_STOPPED) q_leave(0);
      if (q_phase[1] == Q_STOPPED) q_leave(1);
      wait_link_up("at the end");
      wait_drained(200000);
      ports_reopen("at the end");
    end
    final_report();
  end

endmodule
