// Q-Channel and the SLEEP and OFF handshake with the partner, on aclk. A
// request closes our ports, waits until the link domain is quiet and asks the
// partner with PWR_REQ. A partner that accepts has closed its own ports and
// waits for our PWR_ACCEPT before it sleeps, and PWR_ABORT releases it. Both
// dies then run the same entry sequence and leave it on QREQn rising at the
// initiator or on WAKE at the partner.

module cd_pwr_qch #(
    parameter integer MSG_W = 54
) (
    input  wire             aclk,
    input  wire             arst_n,
    input  wire             qreqn,
    output wire             qacceptn,
    output wire             qdeny,
    output wire             qactive,
    input  wire             qch_quiet,
    input  wire             qch_link_up,
    input  wire             qch_asleep,
    input  wire             qch_work,
    input  wire             qch_retrain,
    input  wire             qch_rx_full,
    input  wire             qch_trn_down,
    input  wire             lnk_in_reset,
    input  wire [      1:0] cfg_qstate,
    input  wire [     15:0] cfg_qaccept_to,
    input  wire [     15:0] cfg_qactive_idle,
    input  wire             rx_valid,
    input  wire [MSG_W-1:0] rx_msg,
    output wire             rx_ready,
    output wire             tx_valid,
    output wire [MSG_W-1:0] tx_msg,
    input  wire             tx_ready,
    input  wire             tx_pending,
    input  wire             tx_req_start,
    input  wire [      1:0] rx_lost,
    output wire             qch_block,
    output wire             qch_slp_req,
    output wire             qch_off,
    output wire             qch_override,
    output wire             qch_hold,
    output wire             qch_pwr_en,
    output wire             qch_trn_wake,
    output wire             qch_deep,
    output wire             qch_busy
);

  `include "cd_msg_defs.vh"
  `include "cd_flit_defs.vh"

  localparam integer OP_W = 6;
  localparam integer PAY_W = MSG_W - OP_W;
  localparam integer TX_DEPTH = 4;
  localparam integer TX_CNT_W = 3;

  localparam [3:0] ST_RUN = 4'd0;
  localparam [3:0] ST_CLOSE = 4'd1;
  localparam [3:0] ST_ASK = 4'd2;
  localparam [3:0] ST_CHECK = 4'd3;
  localparam [3:0] ST_COMMIT = 4'd4;
  localparam [3:0] ST_ENTER = 4'd5;
  localparam [3:0] ST_OFF_DOWN = 4'd6;
  localparam [3:0] ST_ASLEEP = 4'd7;
  localparam [3:0] ST_POWER_UP = 4'd8;
  localparam [3:0] ST_RELEASE = 4'd9;
  localparam [3:0] ST_EXIT = 4'd10;
  localparam [3:0] ST_RESUME = 4'd11;

  // Port closure takes two lclk-side flops and the quiet report a further
  // sixteen lclk cycles and two aclk flops, so we look at it after eight
  // aclk cycles. The link domain gets sixteen aclk cycles of power before
  // its reset is released.
  localparam [4:0] SETTLE_CYCLES = 5'd8;
  localparam [4:0] POWER_UP_CYCLES = 5'd16;
  localparam [4:0] SYNC_CYCLES = 5'd4;

  // The partner's PWR_ACCEPT cannot start on the wire before the ACK of
  // PWR_REQ and the quiet time after it, 384 cycles. We decide that much
  // later, less the cycles to the wire, so that the partner commits as its
  // PWR_ACCEPT starts rather than a whole ACK frame earlier.
  localparam [15:0] ANSWER_HOLD = 16'd376;
  localparam [15:0] COUNT_MAX = 16'hFFFF;

  // Received messages
  wire [OP_W-1:0] rx_op = rx_msg[MSG_W-1-:OP_W];
  wire [1:0] rx_target = rx_msg[1:0];
  wire tx_room;
  wire rx_take = rx_valid & tx_room;
  wire rx_req = rx_take & (rx_op == CD_SB_PWR_REQ);
  wire rx_accept = rx_take & (rx_op == CD_SB_PWR_ACCEPT);
  wire rx_deny = rx_take & (rx_op == CD_SB_PWR_DENY);
  wire rx_abort = rx_take & (rx_op == CD_SB_PWR_ABORT);
  wire rx_wake = rx_take & (rx_op == CD_SB_WAKE);
  wire rx_target_ok = (rx_target == CD_PHY_P2) | (rx_target == CD_PHY_P3);

  // verilator lint_off UNUSEDSIGNAL
  // Power messages carry nothing beyond the target state.
  wire [PAY_W-3:0] rx_pay_unused = rx_msg[PAY_W-1:2];
  // verilator lint_on UNUSEDSIGNAL

  // Messages we start ourselves wait for a cycle with no received message,
  // so at most one message is queued per cycle
  wire own_send_ok = ~rx_valid & tx_room;

  assign rx_ready = tx_room;

  wire qch_req_n_s;

  cd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .clk  (aclk),
      .rst_n(arst_n),
      .d    (qreqn),
      .q    (qch_req_n_s)
  );

  wire qch_req = ~qch_req_n_s;

  reg [3:0] qch_state;
  reg qch_initiator;
  reg qch_req_taken;
  reg qch_req_on_wire;
  reg qch_abort_owed;
  reg [1:0] qch_deny_target;
  reg qch_off_q;
  reg [15:0] qch_timer;
  reg [17:0] qch_wait;
  reg [4:0] qch_settle;
  reg qch_deny_q;
  reg qch_accept_n_q;
  reg qch_active_q;
  reg [15:0] qch_idle_count;
  reg qch_wake_seen;
  reg qch_wake_rx;
  reg qch_wake_sent;
  reg qch_lost;
  reg qch_trn_started;
  reg qch_block_q;
  reg qch_slp_req_q;
  reg qch_override_q;
  reg qch_hold_q;
  reg qch_pwr_en_q;
  reg qch_trn_wake_q;
  reg tx_push;
  reg [OP_W-1:0] tx_op;
  wire [1:0] qch_target = qch_off_q ? CD_PHY_P3 : CD_PHY_P2;
  // PWR_DENY names the target it refuses, PWR_ABORT and WAKE carry nothing
  wire [1:0] tx_target = (tx_op == CD_SB_PWR_DENY) ? qch_deny_target :
      ((tx_op == CD_SB_PWR_REQ) || (tx_op == CD_SB_PWR_ACCEPT)) ? qch_target : 2'b00;
  wire [MSG_W-1:0] tx_msg_in = {tx_op, {(PAY_W - 2) {1'b0}}, tx_target};
  wire qch_timed_out = (qch_timer >= cfg_qaccept_to);
  // A PWR_REQ that cannot reach the wire (the partner's sideband stuck in
  // reset) must still end in a deny, so its wait is bounded too
  wire qch_wait_out = ~qch_req_on_wire & (qch_wait >= {cfg_qaccept_to, 2'b00});
  wire qch_answer_due = (qch_timer >= {2'b00, cfg_qaccept_to[15:2]});
  wire qch_accept_ok = qch_quiet & ~qch_retrain & (qch_timer >= ANSWER_HOLD);
  wire qch_settled = (qch_settle >= SETTLE_CYCLES);
  // The partner learns of our request only when PWR_REQ has arrived, and a
  // narrowed partner would return to x16 after its idle time, perhaps with
  // PWR_REQ already on the wire. So the initiator also waits until its
  // receive direction is back at its trained width.
  wire qch_ready = qch_settled & qch_quiet & qch_rx_full;
  wire                 qch_asleep_group = (qch_state == ST_ENTER) | (qch_state == ST_OFF_DOWN) |
      (qch_state == ST_ASLEEP) | (qch_state == ST_POWER_UP) | (qch_state == ST_RELEASE) |
      (qch_state == ST_EXIT);
  wire qch_exit_now = qch_initiator ? ~qch_req : qch_wake_rx;
  wire qch_tx_delivered = ~tx_push & ~tx_valid & ~tx_pending;
  // Our PWR_REQ needs own_send_ok too, so it can never overtake an owed
  // PWR_ABORT in ST_CLOSE
  wire qch_abort_go = qch_abort_owed & own_send_ok;

  // Link loss: the partner's RESET (rx_lost[1]), its LINK_DOWN (rx_lost[0]) or
  // a reset of our own link domain. In OFF both link domains are held in
  // reset on purpose and LINK_DOWN follows, so only RESET counts there.
  wire qch_loss = rx_lost[1] | ((rx_lost[0] | lnk_in_reset) & ~qch_off_q);
  wire [TX_CNT_W-1:0] tx_count;

  // Outgoing messages
  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is watched by the checker only.
  wire tx_unused = |tx_count;
  // verilator lint_on UNUSEDSIGNAL

  cd_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(TX_DEPTH)
  ) u_tx_q (
      .clk      (aclk),
      .rst_n    (arst_n),
      .in_valid (tx_push),
      .in_ready (tx_room),
      .in_data  (tx_msg_in),
      .out_valid(tx_valid),
      .out_ready(tx_ready),
      .out_data (tx_msg),
      .count    (tx_count)
  );

  // Handshake state
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      qch_state       <= ST_RUN;
      qch_initiator   <= 1'b0;
      qch_req_taken   <= 1'b0;
      qch_req_on_wire <= 1'b0;
      qch_abort_owed  <= 1'b0;
      qch_deny_target <= 2'b00;
      qch_off_q       <= 1'b0;
      qch_timer       <= 16'd0;
      qch_wait        <= 18'd0;
      qch_settle      <= 5'd0;
      qch_deny_q      <= 1'b0;
      qch_accept_n_q  <= 1'b1;
      qch_wake_seen   <= 1'b0;
      qch_wake_rx     <= 1'b0;
      qch_wake_sent   <= 1'b0;
      qch_lost        <= 1'b0;
      qch_trn_started <= 1'b0;
      qch_block_q     <= 1'b0;
      qch_slp_req_q   <= 1'b0;
      qch_override_q  <= 1'b0;
      qch_hold_q      <= 1'b0;
      qch_pwr_en_q    <= 1'b1;
      qch_trn_wake_q  <= 1'b0;
      tx_push         <= 1'b0;
      tx_op           <= {OP_W{1'b0}};
    end else begin
      tx_push <= 1'b0;
      if (rx_req) begin
        qch_deny_target <= rx_target;
      end
      if (qch_timer != COUNT_MAX) begin
        qch_timer <= qch_timer + 16'd1;
      end
      if (qch_settle != 5'h1F) begin
        qch_settle <= qch_settle + 5'd1;
      end

      // A local request while we serve the partner is denied
      if (!qch_req) begin
        qch_deny_q <= 1'b0;
      end else if ((qch_state != ST_RUN) && !qch_initiator) begin
        qch_deny_q <= 1'b1;
      end

      // New work or a WAKE while we sleep. Link loss wakes a partner too, so
      // that its link domain can go DOWN and answer new requests with SLVERR.
      if (qch_asleep_group && (qch_work || rx_wake || qch_loss)) begin
        qch_wake_seen <= 1'b1;
      end
      if (qch_asleep_group && (rx_wake || qch_loss)) begin
        qch_wake_rx <= 1'b1;
      end
      if (qch_state == ST_RUN) begin
        qch_lost <= 1'b0;
      end else if (qch_loss) begin
        qch_lost <= 1'b1;
      end

      // cd_trn has left DOWN on the wake. After OFF it starts there.
      if ((qch_state != ST_EXIT) && (qch_state != ST_RESUME)) begin
        qch_trn_started <= 1'b0;
      end else if (!qch_trn_down) begin
        qch_trn_started <= 1'b1;
      end

      case (qch_state)
        ST_RUN: begin
          if (rx_req) begin
            if (rx_target_ok) begin
              qch_initiator <= 1'b0;
              qch_off_q     <= (rx_target == CD_PHY_P3);
              qch_block_q   <= 1'b1;
              qch_settle    <= 5'd0;
              qch_timer     <= 16'd0;
              qch_state     <= ST_CHECK;
            end else begin
              tx_push <= 1'b1;
              tx_op   <= CD_SB_PWR_DENY;
            end
          end else if (qch_req && !qch_deny_q) begin
            qch_initiator   <= 1'b1;
            qch_off_q       <= (cfg_qstate == CD_PHY_P3);
            qch_block_q     <= 1'b1;
            qch_settle      <= 5'd0;
            qch_timer       <= 16'd0;
            qch_req_on_wire <= 1'b0;
            qch_state       <= ST_CLOSE;
          end else if (qch_abort_go) begin
            tx_push        <= 1'b1;
            tx_op          <= CD_SB_PWR_ABORT;
            qch_abort_owed <= 1'b0;
          end
        end

        // Initiator: ports closed, waiting for the link domain to go quiet
        ST_CLOSE: begin
          if (rx_req) begin
            tx_push <= 1'b1;
            tx_op   <= CD_SB_PWR_DENY;
          end else if ((qch_timed_out && !qch_ready) || qch_wait_out ||
                       (qch_settled && qch_retrain)) begin
            qch_block_q <= 1'b0;
            qch_deny_q  <= 1'b1;
            qch_state   <= ST_RUN;
          end else if (qch_abort_go) begin
            tx_push        <= 1'b1;
            tx_op          <= CD_SB_PWR_ABORT;
            qch_abort_owed <= 1'b0;
          end else if (qch_ready && own_send_ok) begin
            tx_push         <= 1'b1;
            tx_op           <= CD_SB_PWR_REQ;
            qch_timer       <= 16'd0;
            qch_req_taken   <= 1'b0;
            qch_req_on_wire <= 1'b0;
            qch_state       <= ST_ASK;
          end
        end

        // Initiator: PWR_REQ sent. Our PWR_ACCEPT tells the partner to go.
        // Until the partner's PWR_ACCEPT arrives a retrain on either die
        // ends the handshake, ours seen as qch_retrain and the partner's as
        // our link leaving ACTIVE.
        ST_ASK: begin
          if (rx_accept && qch_quiet && !qch_retrain) begin
            tx_push   <= 1'b1;
            tx_op     <= CD_SB_PWR_ACCEPT;
            qch_state <= ST_ENTER;
          end else if (rx_accept || rx_deny) begin
            tx_push     <= 1'b1;
            tx_op       <= CD_SB_PWR_ABORT;
            qch_block_q <= 1'b0;
            qch_deny_q  <= 1'b1;
            qch_state   <= ST_RUN;
          end else if ((qch_timed_out || qch_wait_out || qch_retrain || !qch_link_up) &&
                       !rx_take) begin
            // Earlier PWR_REQ and PWR_ABORT frames stuck behind a partner
            // in reset can fill the queue, and a received message then waits
            // for room too. The deny must not wait, so the abort is owed and
            // queued before our next PWR_REQ.
            if (tx_room) begin
              tx_push <= 1'b1;
              tx_op   <= CD_SB_PWR_ABORT;
            end else begin
              qch_abort_owed <= 1'b1;
            end
            qch_block_q <= 1'b0;
            qch_deny_q  <= 1'b1;
            qch_state   <= ST_RUN;
          end else if (rx_req) begin
            tx_push <= 1'b1;
            tx_op   <= CD_SB_PWR_DENY;
          end
        end

        // Partner: ports closed, accept once quiet. We deny after a quarter
        // of our own QACCEPT, which the ACK of PWR_REQ on the sideband mostly
        // hides, so the answer still reaches an initiator with the same setting.
        // A retrain, ours or the initiator's, is denied at once.
        ST_CHECK: begin
          if (rx_abort) begin
            qch_block_q <= 1'b0;
            qch_state   <= ST_RUN;
          end else if (qch_settled && own_send_ok && (qch_accept_ok ||
                       (!qch_quiet && qch_answer_due) || qch_retrain || !qch_link_up)) begin
            tx_push <= 1'b1;
            if (qch_accept_ok) begin
              tx_op     <= CD_SB_PWR_ACCEPT;
              qch_state <= ST_COMMIT;
            end else begin
              tx_op       <= CD_SB_PWR_DENY;
              qch_block_q <= 1'b0;
              qch_state   <= ST_RUN;
            end
          end
        end

        // Partner: committed. Ports stay closed and our own retrains wait
        // until go or abort.
        ST_COMMIT: begin
          if (rx_accept) begin
            qch_state <= ST_ENTER;
          end else if (rx_abort || !qch_link_up) begin
            qch_block_q   <= 1'b0;
            qch_wake_seen <= 1'b0;
            qch_state     <= ST_RUN;
          end else if (rx_req) begin
            tx_push <= 1'b1;
            tx_op   <= CD_SB_PWR_DENY;
          end
          if (qch_work) begin
            qch_wake_seen <= 1'b1;
          end
        end

        // The initiator accepts only once the partner has acknowledged our
        // PWR_ACCEPT. Otherwise a quick exit could wake our link while the
        // partner, still waiting for that frame, goes to sleep under traffic.
        ST_ENTER: begin
          qch_slp_req_q <= 1'b1;
          if (rx_req) begin
            tx_push <= 1'b1;
            tx_op   <= CD_SB_PWR_DENY;
          end else if (qch_slp_req_q && qch_asleep && (!qch_initiator || qch_tx_delivered)) begin
            qch_accept_n_q <= ~qch_initiator;
            if (qch_off_q) begin
              qch_override_q <= 1'b1;
              qch_state      <= ST_OFF_DOWN;
            end else begin
              qch_state <= ST_ASLEEP;
            end
          end
        end

        // Lanes are held in P3 from aclk before the link domain loses power
        ST_OFF_DOWN: begin
          qch_hold_q   <= 1'b1;
          qch_pwr_en_q <= 1'b0;
          qch_state    <= ST_ASLEEP;
        end

        ST_ASLEEP: begin
          qch_settle <= 5'd0;
          if (rx_req) begin
            tx_push <= 1'b1;
            tx_op   <= CD_SB_PWR_DENY;
          end else if (qch_exit_now && own_send_ok) begin
            tx_push       <= qch_initiator;
            tx_op         <= CD_SB_WAKE;
            qch_slp_req_q <= 1'b0;
            if (qch_off_q) begin
              qch_pwr_en_q <= 1'b1;
              qch_state    <= ST_POWER_UP;
            end else begin
              qch_state <= ST_EXIT;
            end
          end else if (!qch_initiator && qch_wake_seen && !qch_wake_sent && own_send_ok) begin
            // The partner asks the initiator to wake, and sleeps until the
            // initiator's own WAKE arrives
            tx_push       <= 1'b1;
            tx_op         <= CD_SB_WAKE;
            qch_wake_sent <= 1'b1;
          end
        end

        ST_POWER_UP: begin
          if (qch_settle == POWER_UP_CYCLES) begin
            qch_hold_q <= 1'b0;
            qch_settle <= 5'd0;
            qch_state  <= ST_RELEASE;
          end
        end

        // After link loss the link stays DOWN until TRAIN is written
        ST_RELEASE: begin
          if ((qch_settle >= SYNC_CYCLES) && !lnk_in_reset) begin
            qch_override_q <= 1'b0;
            qch_trn_wake_q <= ~qch_lost;
            qch_settle     <= 5'd0;
            qch_state      <= ST_EXIT;
          end
        end

        ST_EXIT: begin
          if ((qch_settle >= SYNC_CYCLES) && !qch_asleep) begin
            qch_accept_n_q <= 1'b1;
            qch_state      <= ST_RESUME;
          end
        end

        // Ports reopen once the link is up again, or at once after link
        // loss so that new requests are answered with SLVERR. Our own link
        // layer going DOWN again (DISABLE, a fatal error) is a loss that no
        // partner message reports.
        default: begin
          if (rx_req) begin
            tx_push <= 1'b1;
            tx_op   <= CD_SB_PWR_DENY;
          end else if (qch_link_up || qch_lost || (qch_trn_started && qch_trn_down)) begin
            qch_block_q    <= 1'b0;
            qch_trn_wake_q <= 1'b0;
            qch_wake_seen  <= 1'b0;
            qch_wake_rx    <= 1'b0;
            qch_wake_sent  <= 1'b0;
            qch_lost       <= 1'b0;
            qch_state      <= ST_RUN;
          end
        end
      endcase

      // The answer time runs from the start of PWR_REQ on the sideband wire,
      // because the frame may wait behind other frames and their ACKs long
      // after cd_sbd takes it, so the timer stays at zero until then. A start
      // counts only once cd_sbd has taken our PWR_REQ, because until then it
      // can be the retry of an earlier one that still waits for its ACK.
      if ((qch_state == ST_ASK) && tx_valid && tx_ready &&
          (tx_msg[MSG_W-1-:OP_W] == CD_SB_PWR_REQ)) begin
        qch_req_taken <= 1'b1;
      end
      // The wait for the wire starts once we are quiet and only room in the
      // queue holds PWR_REQ back, which counts as queued
      if (!((qch_state == ST_ASK) || ((qch_state == ST_CLOSE) && qch_ready))) begin
        qch_wait <= 18'd0;
      end else if (!qch_req_on_wire && (qch_wait != {18{1'b1}})) begin
        qch_wait <= qch_wait + 18'd1;
      end
      if ((qch_state == ST_ASK) && !qch_req_on_wire) begin
        qch_timer <= 16'd0;
        if (tx_req_start && qch_req_taken) begin
          qch_req_on_wire <= 1'b1;
        end
      end
    end
  end

  // QACTIVE: wake causes while asleep, otherwise activity within the idle time
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      qch_idle_count <= 16'd0;
      qch_active_q   <= 1'b1;
    end else begin
      if (!qch_quiet || qch_work) begin
        qch_idle_count <= 16'd0;
      end else if (qch_idle_count != COUNT_MAX) begin
        qch_idle_count <= qch_idle_count + 16'd1;
      end
      if (qch_asleep_group) begin
        qch_active_q <= qch_wake_seen;
      end else begin
        qch_active_q <= (qch_idle_count < cfg_qactive_idle);
      end
    end
  end

  assign qacceptn = qch_accept_n_q;
  assign qdeny = qch_deny_q;
  assign qactive = qch_active_q;
  assign qch_block = qch_block_q;
  assign qch_slp_req = qch_slp_req_q;
  assign qch_off = qch_off_q;
  assign qch_override = qch_override_q;
  assign qch_hold = qch_hold_q;
  assign qch_pwr_en = qch_pwr_en_q;
  assign qch_trn_wake = qch_trn_wake_q;
  assign qch_deep = (qch_state == ST_ASLEEP) | (qch_state == ST_POWER_UP);
  // The ports are closed for exactly as long as the handshake is open. The
  // hold takes the same flop, because a decode of the state can pass through
  // ST_RUN between two other states.
  assign qch_busy = qch_block_q;

endmodule
