// Two dies of cd_trn trained against each other through modelled lanes and
// sideband: FEC mode negotiation, the mode kept through retrains and wakes,
// and the lanes each die keeps powered

module tb_cd_trn;

  localparam logic [5:0] OP_TRAIN_REQ = 6'h03;
  localparam logic [5:0] OP_REQ_TAKEN = 6'h3F;
  localparam int REQ_EPOCH_LSB = 8;
  localparam int REQ_LLR_BIT = 0;
  localparam int REQ_FEC_BIT = 5;
  localparam logic [2:0] M_DATA = 3'd4;
  localparam logic [2:0] LST_DOWN = 3'd0;
  localparam logic [2:0] LST_WAIT_PLL = 3'd1;
  localparam logic [2:0] LST_TRAIN = 3'd2;
  localparam logic [2:0] LST_ACTIVE = 3'd3;
  localparam logic [2:0] LST_RETRAIN = 3'd4;
  localparam int LANES = 18;
  localparam logic [2:0] LST_SLEEP = 3'd5;
  localparam int STEP_CYCLES = 200000;

  logic lclk = 1'b0;
  always #1 lclk = ~lclk;

  // Per die, index 0 is die A and 1 is die B
  logic         lrst_n         [2];
  logic  [ 2:0] tx_mode        [2];
  logic         in_valid       [2];
  logic  [53:0] in_msg         [2];
  logic         in_ready       [2];
  logic         out_valid      [2];
  logic  [53:0] out_msg        [2];
  logic         power_off      [2];
  logic         sleep          [2];
  logic         rtx_retrain    [2];
  logic         cfg_auto_train [2];
  logic         cfg_train      [2];
  logic         cfg_retrain    [2];
  logic         cfg_disable    [2];
  logic         fec_en         [2];
  logic         fec_on         [2];
  logic         link_up        [2];
  logic         link_init      [2];
  logic  [ 2:0] lstate         [2];
  logic  [ 1:0] tx_width       [2];
  logic  [ 1:0] rx_width       [2];
  logic  [ 1:0] cfg_width      [2];
  logic         spare_en       [2];
  logic  [17:0] dead_tx        [2];
  logic         reversed       [2];
  logic  [17:0] lane_live      [2];
  logic  [17:0] lane_en        [2];
  logic  [79:0] tx_map         [2];

  // Lanes each die's transmitter must keep powered once ACTIVE, and its width
  logic  [17:0] plan_mask      [2];
  logic  [ 1:0] plan_width     [2];
  int           lane_checks    [2] = '{0, 0};
  int           lane_errors = 0;

  int           seed = 1;
  bit           started = 1'b0;
  int           errors = 0;
  int           checks = 0;
  int           requests       [2] = '{0, 0};
  int           inits          [2] = '{0, 0};
  int           fec_changes    [2] = '{0, 0};
  string        die_name       [2] = '{"A", "B"};

  generate
    for (genvar d = 0; d < 2; d++) begin : g_die
      tb_cd_trn_die u_die (
          .lclk          (lclk),
          .lrst_n        (lrst_n[d]),
          .far_tx_mode   (tx_mode[1-d]),
          .tx_mode       (tx_mode[d]),
          .sbd_trn_valid (out_valid[1-d]),
          .sbd_trn_msg   (out_msg[1-d]),
          .trn_sbd_valid (in_valid[d]),
          .trn_sbd_msg   (in_msg[d]),
          .sbd_trn_ready (in_ready[d]),
          .power_off     (power_off[d]),
          .sleep         (sleep[d]),
          .rtx_retrain   (rtx_retrain[d]),
          .cfg_auto_train(cfg_auto_train[d]),
          .cfg_train     (cfg_train[d]),
          .cfg_retrain   (cfg_retrain[d]),
          .cfg_disable   (cfg_disable[d]),
          .fec_en        (fec_en[d]),
          .cfg_width     (cfg_width[d]),
          .cfg_spare_en  (spare_en[d]),
          .dead_tx       (dead_tx[d]),
          .far_lane_live (lane_live[1-d]),
          .far_reversed  (reversed[1-d]),
          .lane_live     (lane_live[d]),
          .lane_en       (lane_en[d]),
          .tx_map        (tx_map[d]),
          .fec_on        (fec_on[d]),
          .link_up       (link_up[d]),
          .link_init     (link_init[d]),
          .lstate        (lstate[d]),
          .tx_width      (tx_width[d]),
          .rx_width      (rx_width[d])
      );

      // Sideband from this die to the other
      tb_cd_trn_sb u_sb (
          .lclk     (lclk),
          .in_valid (in_valid[d]),
          .in_msg   (in_msg[d]),
          .in_ready (in_ready[d]),
          .out_valid(out_valid[d]),
          .out_msg  (out_msg[d]),
          .out_ready(1'b1)
      );
    end
  endgenerate

  // A TRAIN_REQ delivered to the far die is acknowledged there, and cd_sbd
  // hands the sender a notice with the request's payload behind the frames
  // the far die had sent before
  bit notices_on = 1'b1;
  int notices[2] = '{0, 0};
  logic [47:0] last_req_pay[2];
  always @(posedge lclk) begin
    for (int d = 0; d < 2; d++) begin
      if (notices_on && out_valid[d] && out_msg[d][53:48] == OP_TRAIN_REQ) begin
        if (d == 0) g_die[1].u_sb.notice({OP_REQ_TAKEN, out_msg[d][47:0]}, $urandom_range(600, 150));
        else g_die[0].u_sb.notice({OP_REQ_TAKEN, out_msg[d][47:0]}, $urandom_range(600, 150));
      end
      if (out_valid[1-d] && out_msg[1-d][53:48] == OP_REQ_TAKEN) notices[d]++;
    end
  end

  // Every TRAIN_REQ carries the sender's FEC_EN in bit 5
  always @(posedge lclk) begin
    for (int d = 0; d < 2; d++) begin
      if (lrst_n[d] && in_valid[d] && in_ready[d] && in_msg[d][53:48] == OP_TRAIN_REQ) begin
        requests[d]++;
        last_req_pay[d] = in_msg[d][47:0];
        checks++;
        if (in_msg[d][REQ_FEC_BIT] !== fec_en[d]) begin
          $display("ERROR %0t die %s TRAIN_REQ FEC bit %0b with FEC_EN %0b", $time, die_name[d],
                   in_msg[d][REQ_FEC_BIT], fec_en[d]);
          errors++;
        end
      end
    end
  end

  // Step ends towards cd_sbd. Every LINK_DOWN (or RESET) a die is given is answered by
  // exactly one TRAIN_DONE or LINK_DOWN with payload bit 0 set, a step holds
  // at most one TRAIN_REQ and one LANE_RESULT, and a die that has been ACTIVE
  // for four cycles has ended the step of its last training message.
  localparam logic [5:0] OP_LANE_RESULT = 6'h05;
  localparam logic [5:0] OP_TRAIN_DONE = 6'h06;
  localparam logic [5:0] OP_LINK_DOWN = 6'h07;
  int loss_given[2] = '{0, 0};
  int loss_answered[2] = '{0, 0};
  int step_ends[2] = '{0, 0};
  int step_reqs[2] = '{0, 0};
  int step_results[2] = '{0, 0};
  bit step_open[2] = '{0, 0};
  int active_for[2] = '{0, 0};
  always @(posedge lclk) begin
    for (int d = 0; d < 2; d++) begin
      if (!lrst_n[d]) begin
        loss_given[d] = 0;
        loss_answered[d] = 0;
        step_reqs[d] = 0;
        step_results[d] = 0;
        step_open[d] = 0;
        active_for[d] = 0;
      end else begin
        if (out_valid[1-d] && (out_msg[1-d][53:48] == OP_LINK_DOWN || out_msg[1-d][53:48] == 6'h01))
          loss_given[d]++;
        if (in_valid[d] && in_ready[d]) begin
          case (in_msg[d][53:48])
            OP_TRAIN_DONE, OP_LINK_DOWN: begin
              step_ends[d]++;
              if (in_msg[d][0]) loss_answered[d]++;
              step_reqs[d] = 0;
              step_results[d] = 0;
              step_open[d] = 0;
            end
            OP_TRAIN_REQ: begin
              step_reqs[d]++;
              step_open[d] = 1;
            end
            OP_LANE_RESULT: begin
              step_results[d]++;
              step_open[d] = 1;
            end
            default: ;
          endcase
          if (step_reqs[d] > 1 || step_results[d] > 1) begin
            $display("ERROR %0t die %s hands over a second TRAIN_REQ or LANE_RESULT in one step",
                     $time, die_name[d]);
            errors++;
          end
        end
        if (loss_answered[d] > loss_given[d]) begin
          $display("ERROR %0t die %s answers a LINK_DOWN it was not given", $time, die_name[d]);
          errors++;
          loss_answered[d] = loss_given[d];
        end
        active_for[d] = link_up[d] ? active_for[d] + 1 : 0;
        if (active_for[d] == 4 && step_open[d]) begin
          $display("ERROR %0t die %s is ACTIVE with its training step still open", $time,
                   die_name[d]);
          errors++;
        end
        if (active_for[d] == 4 && loss_answered[d] != loss_given[d]) begin
          $display("ERROR %0t die %s is ACTIVE with %0d LINK_DOWN unanswered", $time, die_name[d],
                   loss_given[d] - loss_answered[d]);
          errors++;
        end
      end
    end
  end

  // The mode changes only at a link-layer initialisation and never in data mode
  logic       fec_prev [2];
  logic [2:0] mode_prev[2];

  always @(posedge lclk) begin
    for (int d = 0; d < 2; d++) begin
      if (started && lrst_n[d] && link_init[d]) inits[d]++;
      if (started && lrst_n[d] && fec_on[d] !== fec_prev[d]) begin
        fec_changes[d]++;
        checks++;
        if (tx_mode[d] == M_DATA || mode_prev[d] == M_DATA || !link_init[d]) begin
          $display("ERROR %0t die %s FEC mode changed to %0b in mode %0d (before %0d), init %0b",
                   $time, die_name[d], fec_on[d], tx_mode[d], mode_prev[d], link_init[d]);
          errors++;
        end
      end
      fec_prev[d]  <= lrst_n[d] ? fec_on[d] : 1'b0;
      mode_prev[d] <= tx_mode[d];
    end
  end

  // The plan of each transmit direction follows the lane map rules alone:
  // good lanes in increasing order, the repair lanes only with SPARE_EN on
  // both dies, and the widest width the lanes and both limits allow
  task automatic make_plan();
    for (int d = 0; d < 2; d++) begin
      int count = 0;
      int map[16];
      int fit;
      int limit;
      int code;
      for (int p = 0; p < LANES; p++) begin
        if (!dead_tx[d][p] && (p < 16 || (spare_en[0] && spare_en[1])) && count < 16) begin
          map[count] = p;
          count++;
        end
      end
      fit = (count >= 16) ? 0 : (count >= 8) ? 1 : 2;
      limit = (cfg_width[0] > cfg_width[1]) ? int'(cfg_width[0]) : int'(cfg_width[1]);
      if (limit > 2) limit = 2;
      code = (fit > limit) ? fit : limit;
      plan_width[d] = 2'(code);
      plan_mask[d]  = '0;
      for (int i = 0; i < (16 >> code); i++) plan_mask[d][map[i]] = 1'b1;
    end
  endtask

  // Lane power in every cycle: none in DOWN, every lane while training so that
  // the lane test sees them all, and only the mapped lanes in ACTIVE and SLEEP
  always @(posedge lclk) begin
    for (int d = 0; d < 2; d++) begin
      if (started && lrst_n[d]) begin
        logic [17:0] expected;
        case (lstate[d])
          LST_DOWN:              expected = '0;
          LST_ACTIVE, LST_SLEEP: expected = plan_mask[d];
          default:               expected = '1;
        endcase
        lane_checks[d]++;
        if (lane_en[d] !== expected) begin
          lane_errors++;
          if (lane_errors <= 10)
            $display("ERROR %0t die %s lane power %05h in state %0d, expected %05h", $time,
                     die_name[d], lane_en[d], lstate[d], expected);
          errors++;
        end
      end
    end
  end

  task automatic fail(input string what);
    $display("ERROR %0t %s", $time, what);
    errors++;
  endtask

  task automatic wait_state(input int d, input logic [2:0] state, input string what);
    int waited = 0;
    while (lstate[d] !== state) begin
      @(posedge lclk);
      if (++waited > STEP_CYCLES) begin
        fail($sformatf("die %s not in state %0d %s (state %0d)", die_name[d], state, what, lstate[d]
             ));
        return;
      end
    end
  endtask

  task automatic wait_active(input string what);
    wait_state(0, LST_ACTIVE, what);
    wait_state(1, LST_ACTIVE, what);
    repeat (50) @(posedge lclk);
    checks++;
    if (!link_up[0] || !link_up[1] || tx_width[0] !== plan_width[0] ||
        tx_width[1] !== plan_width[1] || rx_width[0] !== plan_width[1] ||
        rx_width[1] !== plan_width[0])
      fail($sformatf(
           "link %s: up %0b%0b widths %0d/%0d %0d/%0d, expected %0d/%0d %0d/%0d",
           what,
           link_up[0],
           link_up[1],
           tx_width[0],
           rx_width[0],
           tx_width[1],
           rx_width[1],
           plan_width[0],
           plan_width[1],
           plan_width[1],
           plan_width[0]
           ));
  endtask

  // One-cycle control pulses
  typedef enum int {
    P_TRAIN,
    P_RETRAIN,
    P_RTX_RETRAIN
  } pulse_e;

  task automatic pulse(input int d, input pulse_e which);
    @(posedge lclk);
    case (which)
      P_TRAIN:   cfg_train[d] <= 1'b1;
      P_RETRAIN: cfg_retrain[d] <= 1'b1;
      default:   rtx_retrain[d] <= 1'b1;
    endcase
    @(posedge lclk);
    cfg_train[d]   <= 1'b0;
    cfg_retrain[d] <= 1'b0;
    rtx_retrain[d] <= 1'b0;
  endtask

  task automatic check_fec(input logic expected, input string what);
    for (int d = 0; d < 2; d++) begin
      checks++;
      if (fec_on[d] !== expected)
        fail($sformatf(
             "die %s FEC mode %0b %s, expected %0b", die_name[d], fec_on[d], what, expected));
    end
  endtask

  // Training from DOWN, started by die A, with die B answering on its own
  task automatic train(input string what);
    int inits_before = inits[0];
    pulse(0, P_TRAIN);
    wait_active(what);
    checks++;
    if (inits[0] == inits_before) fail($sformatf("training %s without initialisation", what));
  endtask

  // DISABLE on die A takes both dies DOWN
  task automatic disable_link();
    @(posedge lclk);
    cfg_disable[0] <= 1'b1;
    wait_state(0, LST_DOWN, "after DISABLE");
    wait_state(1, LST_DOWN, "after the partner's DISABLE");
    @(posedge lclk);
    cfg_disable[0] <= 1'b0;
    repeat ($urandom_range(2000, 200)) @(posedge lclk);
  endtask

  // Retrain asked for by die d, either through CD_LINK_CTRL or by cd_rtx
  task automatic retrain(input int d, input bit from_rtx, input string what);
    int inits_before = inits[0] + inits[1];
    pulse(d, from_rtx ? P_RTX_RETRAIN : P_RETRAIN);
    wait (!link_up[0] || !link_up[1]);
    wait_active(what);
    checks++;
    if (inits[0] + inits[1] != inits_before)
      fail($sformatf("retrain %s initialised the link layers", what));
  endtask

  // Both dies to SLEEP, lanes powered down, then woken. With no lane lost the
  // wake must keep the saved maps and send no TRAIN_REQ.
  task automatic sleep_wake(input string what);
    int requests_before = requests[0] + requests[1];
    @(posedge lclk);
    sleep[0] <= 1'b1;
    sleep[1] <= 1'b1;
    wait_state(0, LST_SLEEP, what);
    wait_state(1, LST_SLEEP, what);
    @(posedge lclk);
    power_off[0] <= 1'b1;
    power_off[1] <= 1'b1;
    repeat ($urandom_range(3000, 500)) @(posedge lclk);
    power_off[0] <= 1'b0;
    power_off[1] <= 1'b0;
    sleep[0] <= 1'b0;
    repeat ($urandom_range(40)) @(posedge lclk);
    sleep[1] <= 1'b0;
    wait_active(what);
    checks++;
    if (requests[0] + requests[1] != requests_before)
      fail($sformatf("wake %s fell back to a retrain with the lane test", what));
  endtask

  // Link reset of die d alone: the sideband restarts and tells the partner LINK_DOWN
  task automatic reset_die(input int d);
    @(posedge lclk);
    lrst_n[d] <= 1'b0;
    g_die[0].u_sb.msg_q.delete();
    g_die[0].u_sb.due_q.delete();
    g_die[1].u_sb.msg_q.delete();
    g_die[1].u_sb.due_q.delete();
    if (d == 0) g_die[0].u_sb.link_down(300);
    else g_die[1].u_sb.link_down(300);
    repeat (100) @(posedge lclk);
    lrst_n[d] <= 1'b1;
    wait_state(1 - d, LST_DOWN, "after the partner's reset");
    repeat ($urandom_range(2000, 500)) @(posedge lclk);
    checks++;
    if (fec_on[d] !== 1'b0)
      fail($sformatf("die %s FEC mode %0b after its reset", die_name[d], fec_on[d]));
  endtask

  // A TRAIN written on die A is kept only until die B takes its request. Die B
  // holds its lanes off, so it takes the request and waits in PLL without
  // sending its own.
  task automatic test_keep_ack();
    int requests_before;
    int waited;
    logic [7:0] epoch;

    // Taken, then lost: both dies stay DOWN until the next TRAIN
    power_off[1] <= 1'b1;
    requests_before = requests[0];
    pulse(0, P_TRAIN);
    waited = 0;
    while (notices[0] == 0 && waited++ < STEP_CYCLES) @(posedge lclk);
    if (notices[0] == 0) fail("no ACK notice reached die A");
    repeat (20) @(posedge lclk);
    checks++;
    if (lstate[1] == LST_DOWN || lstate[0] == LST_DOWN)
      fail($sformatf("dies not training after die A's TRAIN (states %0d %0d)", lstate[0], lstate[1]));
    reset_die(1);
    @(posedge lclk);
    power_off[1] <= 1'b0;
    repeat (5000) @(posedge lclk);
    checks++;
    if (lstate[0] != LST_DOWN || lstate[1] != LST_DOWN || requests[0] != requests_before + 1)
      fail($sformatf("after the loss of a taken request: states %0d %0d, %0d TRAIN_REQ from die A",
                     lstate[0], lstate[1], requests[0] - requests_before));
    train("after the loss of a taken request");

    // A notice of an earlier epoch leaves the TRAIN kept, so the partner's
    // LINK_DOWN restarts training
    disable_link();
    notices_on = 1'b0;
    power_off[1] <= 1'b1;
    requests_before = requests[0];
    pulse(0, P_TRAIN);
    wait_state(1, LST_WAIT_PLL, "after die A's request");
    repeat (20) @(posedge lclk);
    epoch = last_req_pay[0][REQ_EPOCH_LSB+:8];
    g_die[1].u_sb.notice({OP_REQ_TAKEN, last_req_pay[0][47:16], epoch - 8'd1, last_req_pay[0][7:0]}, 10);
    repeat (200) @(posedge lclk);
    @(posedge lclk);
    lrst_n[1] <= 1'b0;
    g_die[1].u_sb.msg_q.delete();
    g_die[1].u_sb.due_q.delete();
    g_die[0].u_sb.msg_q.delete();
    g_die[0].u_sb.due_q.delete();
    g_die[1].u_sb.link_down(300);
    repeat (100) @(posedge lclk);
    lrst_n[1] <= 1'b1;
    power_off[1] <= 1'b0;
    notices_on = 1'b1;
    wait_active("after a stale ACK notice and the partner's reset");
    checks++;
    if (requests[0] < requests_before + 2)
      fail("die A did not send its request again after the partner's reset");
  endtask

  // Both dies ACTIVE within limit cycles
  task automatic active_within(input int limit, input string what);
    int waited = 0;
    while (!(link_up[0] && link_up[1]) && waited < limit) begin
      @(posedge lclk);
      waited++;
    end
    checks++;
    if (!(link_up[0] && link_up[1]))
      fail($sformatf("link not ACTIVE %0d cycles %s (states %0d %0d)", limit, what, lstate[0],
                     lstate[1]));
    else $display("%0t link ACTIVE %0d cycles %s", $time, waited, what);
    wait_active(what);
  endtask

  // Sideband changes are made between clock edges, so that the dies and
  // cd_trn_chk see the same frames
  task automatic lose_frames(input int d, input bit on);
    @(negedge lclk);
    if (d == 0) g_die[0].u_sb.lost = on;
    else g_die[1].u_sb.lost = on;
  endtask

  // TRAIN on die A while every frame of die B is lost. In the first round B
  // follows A's request of epoch 1, A times out in REQ and B follows its
  // request of epoch 2 too, a few hundred cycles before B's own time-out
  // would come, and B's frames come back a while after that. Later rounds
  // draw the delays, the start (before or after B's first request) and the
  // length of the outage.
  task automatic test_restart_outage();
    for (int round = 0; round < 4; round++) begin
      int lead = (round == 0) ? 0 : $urandom_range(900);
      int outage = (round == 0) ? $urandom_range(38000, 34000) : $urandom_range(40000, 5000);
      g_die[0].u_sb.fixed_delay = (round == 0) ? 300 : 0;
      g_die[1].u_sb.fixed_delay = (round == 0) ? 300 : 0;
      if (round > 0) disable_link();
      @(posedge lclk);
      if (round == 0) lose_frames(1, 1'b1);
      pulse(0, P_TRAIN);
      repeat (lead) @(posedge lclk);
      lose_frames(1, 1'b1);
      repeat (outage) @(posedge lclk);
      lose_frames(1, 1'b0);
      $display("%0t frames of die B arrive again, states %0d %0d", $time, lstate[0], lstate[1]);
      active_within(32767 + 20000, $sformatf("after an outage of %0d cycles from %0d cycles after TRAIN",
                                              outage, lead));
    end
    g_die[0].u_sb.fixed_delay = 0;
    g_die[1].u_sb.fixed_delay = 0;
  endtask

  // Die A's TRAIN is kept, because the outage takes die B's ACK. B's
  // sideband then restarts, and its RESET restarts A's training on the same
  // epoch. B times out on its own while A waits in REQ, and A must answer B's
  // newer request, because B took A's request before its time-out.
  task automatic test_restart_adopt();
    for (int round = 0; round < 2; round++) begin
      int requests_a;
      int requests_b;
      int waited = 0;
      if (round > 0) disable_link();
      train($sformatf("before round %0d", round));
      repeat ($urandom_range(2000, 500)) @(posedge lclk);
      lose_frames(1, 1'b1);
      pulse(0, P_TRAIN);
      wait_state(1, LST_RETRAIN, "after die A's TRAIN");
      repeat ($urandom_range(8000, 1000)) @(posedge lclk);
      @(negedge lclk);
      g_die[1].u_sb.msg_q.delete();
      g_die[1].u_sb.due_q.delete();
      g_die[1].u_sb.lost = 1'b0;
      g_die[1].u_sb.notice({6'h01, 48'h0}, 300);
      requests_a = requests[0];
      requests_b = requests[1];
      while (requests[1] == requests_b && waited++ < 40000) @(posedge lclk);
      $display("%0t die B restarts on its own, states %0d %0d", $time, lstate[0], lstate[1]);
      active_within(20000, "after die B's time-out");
      checks++;
      if (requests[0] < requests_a + 2)
        fail("die A did not answer die B's newer request with its own");
    end
  endtask

  // TRAIN written on die X in SLEEP, or in the cycle in which ACTIVE enters
  // SLEEP, stays kept. A LINK_DOWN or RESET from the other die's link reset,
  // in SLEEP or during the wake, then restarts X's training with the
  // link-layer-reset flag, and the other die follows under AUTO_TRAIN.
  task automatic test_sleep_loss();
    cfg_auto_train[0] = 1'b1;
    for (int round = 0; round < 8; round++) begin
      int x = round % 2;
      int other = 1 - x;
      bit in_wake = round[1];
      bit at_entry = round[2];
      logic [5:0] loss_op = $urandom_range(1) ? 6'h01 : 6'h07;
      int requests_before;
      int inits_before;
      string written = "in SLEEP";
      string loss = "LINK_DOWN";
      string arrival = "in SLEEP";
      string what;
      if (at_entry) written = "as SLEEP is entered";
      if (loss_op == 6'h01) loss = "RESET";
      if (in_wake) arrival = "during the wake";
      what = $sformatf("round %0d: TRAIN on die %s %s, %s from die %s %s", round, die_name[x],
                       written, loss, die_name[other], arrival);
      $display("%0t sleep_loss %s", $time, what);
      if (round > 0) disable_link();
      train(what);
      repeat ($urandom_range(2000, 500)) @(posedge lclk);

      // Into SLEEP, with TRAIN written there or in the cycle of entry
      @(posedge lclk);
      sleep[0] <= 1'b1;
      sleep[1] <= 1'b1;
      if (at_entry) cfg_train[x] <= 1'b1;
      @(posedge lclk);
      cfg_train[x] <= 1'b0;
      wait_state(0, LST_SLEEP, what);
      wait_state(1, LST_SLEEP, what);
      @(posedge lclk);
      power_off[0] <= 1'b1;
      power_off[1] <= 1'b1;
      repeat ($urandom_range(3000, 500)) @(posedge lclk);
      if (!at_entry) pulse(x, P_TRAIN);
      requests_before = requests[x];
      inits_before = inits[x];

      // The other die's link reset, reported in SLEEP or during the wake
      if (in_wake) begin
        @(posedge lclk);
        power_off[0] <= 1'b0;
        power_off[1] <= 1'b0;
        sleep[0] <= 1'b0;
        sleep[1] <= 1'b0;
        repeat ($urandom_range(150)) @(posedge lclk);
      end else begin
        repeat ($urandom_range(2000, 200)) @(posedge lclk);
      end
      @(negedge lclk);
      lrst_n[other] <= 1'b0;
      g_die[0].u_sb.msg_q.delete();
      g_die[0].u_sb.due_q.delete();
      g_die[1].u_sb.msg_q.delete();
      g_die[1].u_sb.due_q.delete();
      if (other == 0) g_die[0].u_sb.notice({loss_op, 48'h0}, 300);
      else g_die[1].u_sb.notice({loss_op, 48'h0}, 300);
      // The reset ends before our request can reach the die, because cd_sbd
      // drops a training frame that arrives while the link domain is reset
      repeat ($urandom_range(250, 100)) @(posedge lclk);
      lrst_n[other] <= 1'b1;
      if (!in_wake) begin
        wait (lstate[x] != LST_SLEEP);
        repeat ($urandom_range(3000, 200)) @(posedge lclk);
        @(posedge lclk);
        power_off[0] <= 1'b0;
        power_off[1] <= 1'b0;
        sleep[0] <= 1'b0;
        sleep[1] <= 1'b0;
      end
      active_within(20000, {"after the wake, ", what});
      checks++;
      if (requests[x] == requests_before || !last_req_pay[x][REQ_LLR_BIT] ||
          last_req_pay[x][4] || inits[x] == inits_before)
        fail($sformatf("die %s sent %0d TRAIN_REQ, last LLR %0b retrain %0b, %0d initialisations",
                       die_name[x], requests[x] - requests_before, last_req_pay[x][REQ_LLR_BIT],
                       last_req_pay[x][4], inits[x] - inits_before));
    end
  endtask

  task automatic set_fec(input logic a, input logic b);
    @(posedge lclk);
    fec_en[0] <= a;
    fec_en[1] <= b;
    @(posedge lclk);
  endtask

  // FEC_EN pairs in an order that turns the mode on and off again
  task automatic test_negotiate();
    logic [1:0] pairs[$] = '{2'b00, 2'b10, 2'b11, 2'b00, 2'b01, 2'b00, 2'b11, 2'b01, 2'b10};
    foreach (pairs[i]) begin
      logic  expected = pairs[i][1] | pairs[i][0];
      string what = $sformatf("with FEC_EN A %0b B %0b", pairs[i][1], pairs[i][0]);
      set_fec(pairs[i][1], pairs[i][0]);
      train(what);
      check_fec(expected, what);
      disable_link();
      check_fec(expected, {what, " kept in DOWN"});
    end
  endtask

  // The mode stays through retrains and wakes, whatever FEC_EN says meanwhile
  task automatic test_hold();
    set_fec(1'b1, 1'b0);
    train("with FEC_EN on die A");
    check_fec(1'b1, "after training");
    set_fec(1'b0, 1'b0);
    retrain(0, 1'b0, "by die A's RETRAIN");
    check_fec(1'b1, "after die A's RETRAIN with FEC_EN off");
    retrain(1, 1'b1, "by die B's cd_rtx");
    check_fec(1'b1, "after die B's retrain with FEC_EN off");
    sleep_wake("after a wake from SLEEP");
    check_fec(1'b1, "after a wake with FEC_EN off");
    retrain(0, 1'b1, "by die A's cd_rtx after the wake");
    check_fec(1'b1, "after a retrain after the wake");

    // The other way: off at training, FEC_EN set on both later
    disable_link();
    train("with FEC_EN off");
    check_fec(1'b0, "after training with FEC_EN off");
    set_fec(1'b1, 1'b1);
    retrain(1, 1'b0, "by die B's RETRAIN");
    check_fec(1'b0, "after a retrain with FEC_EN on");
    sleep_wake("after a second wake");
    check_fec(1'b0, "after a wake with FEC_EN on");

    // A link-layer reset samples FEC_EN again
    disable_link();
    check_fec(1'b0, "in DOWN before training again");
    train("after DISABLE with FEC_EN on");
    check_fec(1'b1, "after a link-layer reset with FEC_EN on");
  endtask

  // Link-layer resets from DISABLE and from a reset of either die
  task automatic test_relink();
    set_fec(1'b0, 1'b1);
    train("with FEC_EN on die B");
    check_fec(1'b1, "after training");
    set_fec(1'b0, 1'b0);
    disable_link();
    train("after DISABLE with FEC_EN off");
    check_fec(1'b0, "after training again with FEC_EN off");

    set_fec(1'b1, 1'b0);
    reset_die(1);
    check_fec(1'b0, "on die A in DOWN after die B's reset");
    train("after die B's reset");
    check_fec(1'b1, "after die B's reset with FEC_EN on die A");

    set_fec(1'b0, 1'b0);
    retrain(1, 1'b1, "with FEC_EN off on both");
    check_fec(1'b1, "after a retrain");
    reset_die(0);
    train("after die A's reset");
    check_fec(1'b0, "after die A's reset with FEC_EN off");

    set_fec(1'b0, 1'b1);
    reset_die(0);
    train("after die A's second reset");
    check_fec(1'b1, "after die A's reset with FEC_EN on die B");
  endtask

  // Random steps from ACTIVE, with FEC_EN changed at random in between. The
  // expected mode is taken only when a step trains from DOWN.
  task automatic test_random();
    logic [1:0] enables = 2'($urandom);
    logic expected = |enables;
    set_fec(enables[1], enables[0]);
    train("at the start");
    check_fec(expected, "at the start");
    for (int n = 0; n < 16; n++) begin
      int step = $urandom_range(5);
      string what;
      enables = 2'($urandom);
      set_fec(enables[1], enables[0]);
      case (step)
        0, 1: begin
          what = $sformatf("step %0d retrain from die %0d", n, step);
          retrain(step, 1'($urandom), what);
        end
        2: begin
          what = $sformatf("step %0d wake", n);
          sleep_wake(what);
        end
        3: begin
          what = $sformatf("step %0d DISABLE", n);
          disable_link();
          check_fec(expected, {what, " in DOWN"});
          train(what);
          expected = |enables;
        end
        default: begin
          int d = $urandom_range(1);
          what = $sformatf("step %0d reset of die %s", n, die_name[d]);
          reset_die(d);
          train(what);
          expected = |enables;
        end
      endcase
      check_fec(expected, $sformatf("after %s with FEC_EN %b", what, enables));
    end
  endtask

  // Lane power with narrower limits, unused repair lanes, dead lanes and
  // reversal, each configuration trained from DOWN, retrained and woken
  task automatic test_lanes();
    for (int n = 0; n < 8; n++) begin
      string what;
      if (n > 0) disable_link();
      for (int d = 0; d < 2; d++) begin
        cfg_width[d] <= 2'($urandom_range(2));
        spare_en[d]  <= 1'($urandom);
        dead_tx[d]   <= '0;
        reversed[d]  <= 1'($urandom);
      end
      @(posedge lclk);
      case (n)
        0: begin
          cfg_width[0] <= 2'd1;
          cfg_width[1] <= 2'd0;
          spare_en[0]  <= 1'b1;
          spare_en[1]  <= 1'b1;
        end
        1: begin
          cfg_width[0] <= 2'd0;
          cfg_width[1] <= 2'd2;
        end
        2: begin
          cfg_width[0] <= 2'd0;
          cfg_width[1] <= 2'd0;
          spare_en[0]  <= 1'b1;
          spare_en[1]  <= 1'b1;
        end
        default: begin
          for (int d = 0; d < 2; d++) begin
            cfg_width[d] <= 2'($urandom_range(3) == 0 ? $urandom_range(2) : 0);
            repeat ($urandom_range(2)) dead_tx[d][$urandom_range(LANES - 1)] <= 1'b1;
          end
        end
      endcase
      @(posedge lclk);
      make_plan();
      what = $sformatf("round %0d, limits %0d/%0d, spares %0b%0b, dead %05h/%05h, reversed %0b%0b",
                       n, cfg_width[0], cfg_width[1], spare_en[0], spare_en[1], dead_tx[0],
                       dead_tx[1], reversed[0], reversed[1]);
      $display("lanes %s: plan A %05h x%0d, B %05h x%0d", what, plan_mask[0],
               16 >> plan_width[0], plan_mask[1], 16 >> plan_width[1]);
      train(what);
      repeat ($urandom_range(1000, 500)) @(posedge lclk);
      retrain($urandom_range(1), 1'($urandom), {what, ", retrained"});
      repeat ($urandom_range(1000, 500)) @(posedge lclk);
      sleep_wake({what, ", woken"});
      repeat ($urandom_range(1000, 500)) @(posedge lclk);
    end
  endtask

  // Watchdog
  initial begin
    repeat (20000000) @(posedge lclk);
    $display("ERROR watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string test_name = "negotiate";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("TEST=%s", test_name));
    void'($urandom(seed));
    $display("tb_cd_trn: test %s seed %0d", test_name, seed);

    for (int d = 0; d < 2; d++) begin
      lrst_n[d] = 1'b1;
      power_off[d] = 1'b0;
      sleep[d] = 1'b0;
      rtx_retrain[d] = 1'b0;
      cfg_auto_train[d] = (d == 1);
      cfg_train[d] = 1'b0;
      cfg_retrain[d] = 1'b0;
      cfg_disable[d] = 1'b0;
      fec_en[d] = 1'b0;
      cfg_width[d] = 2'd0;
      spare_en[d] = 1'b1;
      dead_tx[d] = '0;
      reversed[d] = 1'b0;
    end
    make_plan();

    // Assertions wait for the first reset, because flops start from random values
    $assertoff;
    #5;
    lrst_n[0] = 1'b0;
    lrst_n[1] = 1'b0;
    repeat (4) @(posedge lclk);
    lrst_n[0] = 1'b1;
    lrst_n[1] = 1'b1;
    $asserton;
    @(posedge lclk);
    started = 1'b1;
    repeat ($urandom_range(200, 20)) @(posedge lclk);
    check_fec(1'b0, "after reset");

    case (test_name)
      "negotiate": test_negotiate();
      "hold": test_hold();
      "relink": test_relink();
      "random": test_random();
      "lanes": test_lanes();
      "keep_ack": test_keep_ack();
      "restart_outage": test_restart_outage();
      "restart_adopt": test_restart_adopt();
      "sleep_loss": test_sleep_loss();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("TRAIN_REQ A %0d B %0d, initialisations A %0d B %0d, mode changes A %0d B %0d",
             requests[0], requests[1], inits[0], inits[1], fec_changes[0], fec_changes[1]);
    $display("lane power checked in %0d and %0d cycles", lane_checks[0], lane_checks[1]);
    $display("checks %0d, errors %0d", checks, errors);
    $display("step ends handed over: die A %0d, die B %0d, ACK notices A %0d B %0d", step_ends[0],
             step_ends[1], notices[0], notices[1]);
    if (step_ends[0] == 0 || step_ends[1] == 0) begin
      $display("ERROR no step end handed over");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
