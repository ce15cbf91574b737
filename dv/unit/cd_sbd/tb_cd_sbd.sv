// Two cd_sbd back to back with random client traffic, wire errors and resets

module tb_cd_sbd;

  localparam int MSG_W = 54;
  localparam int STREAMS = 6;
  localparam int CLIENTS = 3;
  localparam int RELAX_CYCLES = 30000;
  localparam int UP_LIMIT = 20000;
  localparam logic [5:0] OP_LINK_DOWN = 6'h07;
  localparam logic [5:0] OP_ACK = 6'h02;
  localparam logic [5:0] OP_TRAIN_DONE = 6'h06;
  localparam logic [5:0] OP_TRAIN_REQ = 6'h03;
  localparam logic [5:0] OP_REQ_TAKEN = 6'h3F;
  localparam int STEP_GRACE = 400;
  localparam logic [5:0] OP_REG_RD = 6'h0D;
  localparam logic [5:0] OP_REG_WR = 6'h0E;
  localparam logic [5:0] OP_REG_RESP = 6'h0F;

  // Clocks and resets, side 0 is A and side 1 is B
  logic aclk = 1'b0;
  logic [1:0] lclk = 2'b00;
  logic [1:0] arst_in_n = 2'b11;
  logic [1:0] lrst_in_n = 2'b11;
  logic [1:0] arst_n;
  logic [1:0] lrst_n;
  logic [1:0] lnk_in_reset;
  logic [1:0] lnk_hold = 2'b00;

  // Sideband wires, each direction through an error injector
  logic [1:0] tx_clk;
  logic [1:0] tx_data;
  logic [1:0] rx_clk;
  logic [1:0] rx_data;

  // Client ports per side
  logic [1:0] trn_out_valid, trn_out_ready, trn_in_valid, trn_in_ready;
  logic [1:0] pwr_out_valid, pwr_out_ready, pwr_in_valid, pwr_in_ready;
  logic [1:0] reg_out_valid, reg_out_ready, reg_in_valid, reg_in_ready;
  logic [MSG_W-1:0] trn_out_msg[2], trn_in_msg[2];
  logic [MSG_W-1:0] pwr_out_msg[2], pwr_in_msg[2];
  logic [MSG_W-1:0] reg_out_msg[2], reg_in_msg[2];
  logic [1:0] sbd_up;
  logic [1:0] sbd_err;
  logic [1:0] reg_lost;
  logic [1:0] reg_flush;
  logic [1:0] req_start;
  int req_frames[2];
  int req_pulses[2];
  int crc_frames[2];

  // Test state
  int seed = 1;
  int messages = 120;
  int errors = 0;
  int cycle = 0;
  bit traffic_on = 1'b0;
  bit wire_errors_on = 1'b0;
  int err_rate = 3000;
  int src_pct = 30;
  int sink_pml = 700;
  int sent_last[STREAMS];
  int sent_at_reset[STREAMS];
  int rx_last[STREAMS];
  int rx_count[STREAMS];
  int relax_until[STREAMS];
  int ld_expect[2];
  int ld_relax_until[2];
  int ld_seen[2];
  int wire_err_count[2];
  int err_pulses[2];
  int reg_lost_pulses[2];
  int resets_done = 0;

  // Register messages from before a reset: the serial of the last one each
  // side handed to its sideband before its own reset (requests) and before
  // the partner's RESET reached it (answers)
  int req_limit[2];
  int resp_limit[2];
  int own_reset_cycle[2];
  int flush_cycle[2];
  int stale_errors = 0;

  // Register messages offered by the directed case instead of the random source
  bit reg_direct = 1'b0;
  int direct_asked[2];
  int direct_done[2];
  logic [5:0] direct_op[2];
  bit reg_sink_hold[2];
  bit reg_sink_at_flush[2];
  bit reg_sink_on_valid[2];
  logic [1:0] reg_sink_random;
  int reg_seen[int];

  // Source state per side and client
  int src_serial[2][CLIENTS];

  // Training step ends. A cd_trn source answers every LINK_DOWN it is given
  // with TRAIN_DONE (payload bit 0 set), and the stale_trn case asks for
  // plain step ends as well, and then lets its source hand over at most two
  // messages per step, as cd_trn does. For each side we keep the serial of the last
  // cd_trn message it handed over before each step end, and the aclk cycle
  // of that step end.
  bit trn_only = 1'b0;
  bit step_cap = 1'b0;
  int trn_sink_pml = -1;
  int answer_owed[2];
  int steps_asked[2];
  int step_limit[2][$];
  int step_cycle[2][$];
  int steps_done[2];
  int step_msgs[2];
  int stale_trn_errors = 0;
  // After a reset of side x, the partner's cd_trn messages from before its
  // answer to x's LINK_DOWN (or RESET) must not reach x's cd_trn queue
  bit await_answer[2];
  int answer_limit[2];
  int answer_reset_cycle[2];
  bit ld_first_check = 1'b0;
  int link_reset_cycle[2];
  int ld_first_errors = 0;
  int void_frames = 0;

  // Frames decoded from each transmit wire, and single cd_trn and cd_pwr
  // messages offered by the directed case
  typedef struct {
    logic [5:0] op;
    logic [5:0] acked;
    int serial;
    int start;
    int finish;
  } frame_t;
  frame_t wire_log[2][$];
  int trn_direct_asked[2] = '{0, 0};
  int trn_direct_done[2] = '{0, 0};
  int pwr_direct_asked[2] = '{0, 0};
  int pwr_direct_done[2] = '{0, 0};

  // TRAIN_REQ payloads of each side that the partner passed to its cd_trn,
  // by serial, and the notices of their ACK
  logic [47:0] req_taken[2][int];
  int req_push_cycle[2][int];
  int taken_seen[2][int];
  int taken_count[2] = '{0, 0};

  // cd_trn sink held off, so that the partner's frames find no room
  bit [1:0] trn_sink_hold = 2'b00;

  // A TRAIN_REQ transmission starts, and a sent frame is outstanding
  logic [1:0] req_fire;
  logic [1:0] sent_waiting;

  // Clocks in ps: aclk 100 MHz, two unrelated link clocks near 480 MHz
  always #5000 aclk = ~aclk;
  always #1042 lclk[0] = ~lclk[0];
  always #1055 lclk[1] = ~lclk[1];

  always @(posedge aclk) cycle <= cycle + 1;

  for (genvar side = 0; side < 2; side++) begin : g_side
    logic lrst_raw_n;

    // Reset synchronizers as in cd_top, starting high so that the first
    // reset has a falling edge to act on
    logic [1:0] arst_pipe = 2'b11;
    logic [1:0] lrst_pipe = 2'b11;

    assign req_fire[side] = u_sbd.sbd_tx_fire & u_sbd.sbd_send_data &
        (u_sbd.sbd_out_op == OP_TRAIN_REQ);
    assign sent_waiting[side] = u_sbd.sbd_out_valid & u_sbd.sbd_out_sent;

    // OFF holds the link domain in reset, as in cd_top
    assign lrst_raw_n = lrst_in_n[side] & arst_in_n[side] & ~lnk_hold[side];

    always @(posedge aclk or negedge arst_in_n[side]) begin
      if (!arst_in_n[side]) arst_pipe <= 2'b00;
      else arst_pipe <= {arst_pipe[0], 1'b1};
    end
    assign arst_n[side] = arst_pipe[1];

    always @(posedge lclk[side] or negedge lrst_raw_n) begin
      if (!lrst_raw_n) lrst_pipe <= 2'b00;
      else lrst_pipe <= {lrst_pipe[0], 1'b1};
    end
    assign lrst_n[side] = lrst_pipe[1];

    logic [1:0] lnk_pipe = 2'b00;
    always @(posedge aclk or negedge arst_n[side]) begin
      if (!arst_n[side]) lnk_pipe <= 2'b11;
      else lnk_pipe <= {lnk_pipe[0], ~lrst_n[side]};
    end
    assign lnk_in_reset[side] = lnk_pipe[1];

    cd_sbd u_sbd (
        .aclk             (aclk),
        .arst_n           (arst_n[side]),
        .lclk             (lclk[side]),
        .lrst_n           (lrst_n[side]),
        .lnk_in_reset     (lnk_in_reset[side]),
        .pwr_lnk_hold     (lnk_hold[side]),
        .sb_tx_clk        (tx_clk[side]),
        .sb_tx_data       (tx_data[side]),
        .sb_rx_clk        (rx_clk[side]),
        .sb_rx_data       (rx_data[side]),
        .sbd_trn_valid    (trn_out_valid[side]),
        .sbd_trn_msg      (trn_out_msg[side]),
        .trn_sbd_ready    (trn_out_ready[side]),
        .trn_sbd_valid    (trn_in_valid[side]),
        .trn_sbd_msg      (trn_in_msg[side]),
        .sbd_trn_ready    (trn_in_ready[side]),
        .sbd_pwr_valid    (pwr_out_valid[side]),
        .sbd_pwr_msg      (pwr_out_msg[side]),
        .pwr_sbd_ready    (pwr_out_ready[side]),
        .pwr_sbd_valid    (pwr_in_valid[side]),
        .pwr_sbd_msg      (pwr_in_msg[side]),
        .sbd_pwr_ready    (pwr_in_ready[side]),
        .sbd_reg_valid    (reg_out_valid[side]),
        .sbd_reg_msg      (reg_out_msg[side]),
        .reg_sbd_ready    (reg_out_ready[side]),
        .reg_sbd_valid    (reg_in_valid[side]),
        .reg_sbd_msg      (reg_in_msg[side]),
        .sbd_reg_ready    (reg_in_ready[side]),
        .sbd_pwr_busy     (),
        .sbd_pwr_req_start(req_start[side]),
        .sbd_pwr_lost     (),
        .sbd_up           (sbd_up[side]),
        .sbd_reg_err      (sbd_err[side]),
        .sbd_reg_lost     (reg_lost[side]),
        .sbd_reg_flush    (reg_flush[side])
    );

    // Wire errors: a flipped data bit or a lost clock pulse, four aclk
    // cycles long so that exactly one sample point is hit
    int hold_left = 0;
    bit kind_clock = 1'b0;
    always @(posedge aclk) begin
      if (hold_left > 0) begin
        hold_left <= hold_left - 1;
      end else if (wire_errors_on && ($urandom_range(err_rate - 1) == 0)) begin
        hold_left <= 4;
        kind_clock <= ($urandom_range(3) == 0);
        wire_err_count[side] <= wire_err_count[side] + 1;
      end
    end
    assign rx_clk[1-side]  = tx_clk[side] & ~((hold_left > 0) & kind_clock);
    assign rx_data[1-side] = tx_data[side] ^ ((hold_left > 0) & ~kind_clock);

    always @(posedge aclk) if (sbd_err[side]) err_pulses[side] <= err_pulses[side] + 1;
    always @(posedge aclk) if (reg_lost[side]) reg_lost_pulses[side] <= reg_lost_pulses[side] + 1;

    // PWR_REQ start pulses against the frames decoded from the transmit
    // wires: a pulse three aclk cycles before the first clock edge of every
    // PWR_REQ frame, and at no other time
    localparam logic [5:0] OP_PWR_REQ = 6'h08;
    localparam int START_LEAD = 3;
    localparam int QUIET_ACLK = 32 * 4;
    logic prev_clk = 1'b0;
    int last_fall = -1;
    logic [63:0] wire_bits;
    int wire_count = 0;
    int pulse_cycle = -1;
    int first_edge = -1;
    always @(posedge aclk) begin
      if (!arst_n[side]) begin
        // A reset cuts the frame of a pending pulse
        if (pulse_cycle >= 0) req_pulses[side]--;
        wire_count  = 0;
        pulse_cycle = -1;
        last_fall   = -1;
      end else begin
        if (req_start[side]) begin
          if (pulse_cycle >= 0) begin
            $display("ERROR side %0d: second PWR_REQ start pulse before its frame at cycle %0d",
                     side, cycle);
            errors++;
          end
          pulse_cycle = cycle;
          req_pulses[side]++;
        end
        // Every frame follows the last one after 32 bit times of quiet
        if (!tx_clk[side] && prev_clk) last_fall = cycle;
        if (tx_clk[side] && !prev_clk && wire_count == 0 && last_fall >= 0 &&
            cycle - last_fall < QUIET_ACLK) begin
          $display("ERROR side %0d: frame at cycle %0d only %0d aclk cycles after the last one",
                   side, cycle, cycle - last_fall);
          errors++;
        end
        if (tx_clk[side] && !prev_clk) begin
          if (wire_count == 0) first_edge = cycle;
          wire_bits = {wire_bits[62:0], tx_data[side]};
          wire_count++;
          if (wire_count == 64) begin
            wire_count = 0;
            crc_frames[side]++;
            if (frame_remainder(wire_bits) != 8'h00) begin
              $display("ERROR side %0d: frame %h from cycle %0d fails the CRC-8 check", side,
                       wire_bits, first_edge);
              errors++;
            end
            if (wire_bits[63:58] == OP_PWR_REQ) begin
              req_frames[side]++;
              if (pulse_cycle < 0 || first_edge - pulse_cycle != START_LEAD) begin
                $display("ERROR side %0d: PWR_REQ frame from cycle %0d, start pulse at %0d", side,
                         first_edge, pulse_cycle);
                errors++;
              end
            end else if (pulse_cycle >= 0) begin
              $display("ERROR side %0d: start pulse at cycle %0d for a frame with opcode %h", side,
                       pulse_cycle, wire_bits[63:58]);
              errors++;
            end
            pulse_cycle = -1;
          end
        end
      end
      prev_clk = tx_clk[side];
    end

    // cd_trn messages of the partner as they enter our cd_trn queue. One
    // handed over before a step end of the partner may still arrive if it
    // was on the wire at that step end, so within STEP_GRACE cycles.
    always @(posedge aclk) begin
      if (arst_n[side] && g_side[side].u_sbd.sbd_trn_out_push) begin
        logic [MSG_W-1:0] msg;
        int serial;
        msg = g_side[side].u_sbd.sbd_trn_out_msg;
        serial = int'(msg[31:0]);
        if (msg[MSG_W-1-:6] == OP_TRAIN_REQ) begin
          req_taken[1-side][serial] = msg[47:0];
          req_push_cycle[1-side][serial] = cycle;
        end
        if (msg[MSG_W-1-:6] >= 6'h03 && msg[MSG_W-1-:6] <= 6'h05) begin
          for (int k = 0; k < step_limit[1-side].size(); k++) begin
            if (serial <= step_limit[1-side][k]) begin
              if (cycle > step_cycle[1-side][k] + STEP_GRACE) begin
                $display("ERROR side %0d: message %0d of side %0d arrived at cycle %0d, after the step end at %0d",
                         side, serial, 1 - side, cycle, step_cycle[1-side][k]);
                errors++;
                stale_trn_errors++;
              end
              break;
            end
          end
          if (answer_reset_cycle[side] > 0 && cycle > answer_reset_cycle[side] &&
              (await_answer[side] || serial <= answer_limit[side])) begin
            $display("ERROR side %0d: message %0d that side %0d sent before it had our LINK_DOWN arrived at cycle %0d",
                     side, serial, 1 - side, cycle);
            errors++;
            stale_trn_errors++;
          end
        end
      end
    end

    // After a reset of our link domain, the first frame we start other than
    // an ACK or the opcode-zero frame that replaces a training frame on the
    // wire is LINK_DOWN
    logic prev_ld_clk = 1'b0;
    logic prev_lnk = 1'b1;
    logic [63:0] ld_bits;
    int ld_count = 0;
    int ld_start = 0;
    bit ld_pending = 1'b0;
    always @(posedge aclk) begin
      if (!arst_n[side]) begin
        ld_count = 0;
        ld_pending = 1'b0;
        prev_lnk = 1'b1;
      end else begin
        if (lnk_in_reset[side] && !prev_lnk) begin
          ld_pending = 1'b1;
          link_reset_cycle[side] = cycle;
        end
        prev_lnk = lnk_in_reset[side];
        if (tx_clk[side] && !prev_ld_clk) begin
          if (ld_count == 0) ld_start = cycle;
          ld_bits = {ld_bits[62:0], tx_data[side]};
          ld_count++;
          if (ld_count == 64) begin
            ld_count = 0;
            if (ld_bits[63:58] == 6'h00) void_frames++;
            wire_log[side].push_back('{ld_bits[63:58], ld_bits[13:8], int'(ld_bits[39:8]), ld_start,
                                       cycle});
            if (ld_first_check && ld_pending && ld_start > link_reset_cycle[side] &&
                ld_bits[63:58] != OP_ACK && ld_bits[63:58] != 6'h00) begin
              if (ld_bits[63:58] != OP_LINK_DOWN) begin
                $display("ERROR side %0d: frame %h from cycle %0d goes ahead of LINK_DOWN", side,
                         ld_bits, ld_start);
                errors++;
                ld_first_errors++;
              end
              ld_pending = 1'b0;
            end
          end
        end
      end
      prev_ld_clk = tx_clk[side];
    end

    // Sources: messages carry the stream number and a serial in the payload
    function automatic logic [MSG_W-1:0] make_msg(int client, int serial, int stream);
      logic [5:0] op;
      case (client)
        0: op = 6'($urandom_range(5, 3));
        1: op = 6'($urandom_range(12, 8));
        default: op = 6'($urandom_range(15, 13));
      endcase
      return {op, 8'(stream), 8'($urandom), 32'(serial)};
    endfunction

    always @(posedge lclk[side] or negedge lrst_n[side]) begin
      if (!lrst_n[side]) begin
        trn_in_valid[side] <= 1'b0;
        answer_owed[side] = 0;
        step_msgs[side] = 0;
      end else if (trn_in_valid[side] && trn_in_ready[side]) begin
        if (trn_in_msg[side][MSG_W-1-:6] == OP_TRAIN_DONE) begin
          // The step end drops what we handed over before it and was not yet
          // on the wire, so the partner may see a gap in our serials
          relax_until[side*CLIENTS] = cycle + RELAX_CYCLES;
          step_limit[side].push_back(sent_last[side*CLIENTS]);
          step_cycle[side].push_back(cycle);
          steps_done[side]++;
          step_msgs[side] = 0;
          if (trn_in_msg[side][0]) begin
            answer_owed[side] = answer_owed[side] - 1;
            if (await_answer[1-side]) begin
              await_answer[1-side] = 1'b0;
              answer_limit[1-side] = sent_last[side*CLIENTS];
            end
          end else begin
            steps_asked[side] = steps_asked[side] - 1;
          end
        end else begin
          sent_last[side*CLIENTS] <= src_serial[side][0];
          src_serial[side][0] <= src_serial[side][0] + 1;
          step_msgs[side]++;
        end
        trn_in_valid[side] <= 1'b0;
      end else if (!trn_in_valid[side] && (answer_owed[side] > 0 || steps_asked[side] > 0)) begin
        trn_in_valid[side] <= 1'b1;
        trn_in_msg[side]   <= {OP_TRAIN_DONE, 47'd0, answer_owed[side] > 0};
      end else if (!trn_in_valid[side] && trn_direct_asked[side] != trn_direct_done[side]) begin
        trn_in_valid[side] <= 1'b1;
        trn_in_msg[side]   <= {OP_TRAIN_REQ, 8'(side * CLIENTS), 8'hA5, 32'(src_serial[side][0])};
        trn_direct_done[side]++;
      end else if (!trn_in_valid[side] && traffic_on && src_serial[side][0] <= messages &&
                   (!step_cap || step_msgs[side] < 2) &&
                   $urandom_range(
              99
          ) < src_pct / 4) begin
        trn_in_valid[side] <= 1'b1;
        trn_in_msg[side]   <= make_msg(0, src_serial[side][0], side * CLIENTS);
      end
    end

    always @(posedge aclk or negedge arst_n[side]) begin
      if (!arst_n[side]) begin
        pwr_in_valid[side] <= 1'b0;
        reg_in_valid[side] <= 1'b0;
        direct_done[side] <= direct_asked[side];
      end else begin
        if (pwr_in_valid[side] && pwr_in_ready[side]) begin
          sent_last[side*CLIENTS+1] <= src_serial[side][1];
          src_serial[side][1] <= src_serial[side][1] + 1;
          pwr_in_valid[side] <= 1'b0;
        end else if (!pwr_in_valid[side] && pwr_direct_asked[side] != pwr_direct_done[side]) begin
          pwr_in_valid[side] <= 1'b1;
          pwr_in_msg[side]   <= {6'h09, 8'(side * CLIENTS + 1), 8'd0, 32'(src_serial[side][1])};
          pwr_direct_done[side] <= pwr_direct_done[side] + 1;
        end else if (!pwr_in_valid[side] && traffic_on && !trn_only && src_serial[side][1] <= messages &&
                     $urandom_range(
                99
            ) < src_pct) begin
          pwr_in_valid[side] <= 1'b1;
          pwr_in_msg[side]   <= make_msg(1, src_serial[side][1], side * CLIENTS + 1);
        end
        if (reg_in_valid[side] && reg_in_ready[side]) begin
          sent_last[side*CLIENTS+2] <= src_serial[side][2];
          src_serial[side][2] <= src_serial[side][2] + 1;
          reg_in_valid[side] <= 1'b0;
        end else if (!reg_in_valid[side] && reg_direct) begin
          if (direct_asked[side] != direct_done[side]) begin
            reg_in_valid[side] <= 1'b1;
            reg_in_msg[side] <= {direct_op[side], 8'(side * CLIENTS + 2), 8'd0, 32'(src_serial[side][2])};
            direct_done[side] <= direct_done[side] + 1;
          end
        end else if (!reg_in_valid[side] && traffic_on && !trn_only && src_serial[side][2] <= messages &&
                     $urandom_range(
                99
            ) < src_pct) begin
          reg_in_valid[side] <= 1'b1;
          reg_in_msg[side]   <= make_msg(2, src_serial[side][2], side * CLIENTS + 2);
        end
      end
    end

    // Sinks with random backpressure
    always @(posedge lclk[side]) begin
      trn_out_ready[side] <= lrst_n[side] && !trn_sink_hold[side] &&
          ($urandom_range(999) < ((trn_sink_pml >= 0) ? trn_sink_pml : sink_pml));
    end
    always @(posedge aclk) begin
      pwr_out_ready[side] <= arst_n[side] && ($urandom_range(999) < sink_pml);
      reg_sink_random[side] <= arst_n[side] && !reg_sink_hold[side] && ($urandom_range(999) < sink_pml);
    end
    assign reg_out_ready[side] = (reg_sink_random[side] & (!reg_sink_on_valid[side] | reg_out_valid[side])) |
        (reg_sink_at_flush[side] & reg_flush[side]);

    always @(posedge lclk[side]) begin
      if (trn_out_valid[side] && trn_out_ready[side]) begin
        if (trn_out_msg[side][MSG_W-1-:6] == OP_LINK_DOWN) begin
          ld_seen[side] <= ld_seen[side] + 1;
          answer_owed[side] = answer_owed[side] + 1;
          if (ld_expect[side] > 0) begin
            ld_expect[side] <= 0;
          end else if (cycle > ld_relax_until[side]) begin
            $display("ERROR side %0d: LINK_DOWN delivered without a partner reset at cycle %0d",
                     side, cycle);
            errors++;
          end
        end else if (trn_out_msg[side][MSG_W-1-:6] == OP_REQ_TAKEN) begin
          check_taken(side, trn_out_msg[side]);
        end else if (trn_out_msg[side][MSG_W-1-:6] != OP_TRAIN_DONE) begin
          check_delivery(0, side, trn_out_msg[side]);
        end
      end
    end

    always @(posedge aclk) begin
      if (pwr_out_valid[side] && pwr_out_ready[side]) check_delivery(1, side, pwr_out_msg[side]);
      if (reg_out_valid[side] && reg_out_ready[side]) check_delivery(2, side, reg_out_msg[side]);
    end

    // A reset voids register traffic in both directions. Our requests
    // handed over before our reset must not reach the partner's client after
    // our RESET has reached the partner, and our answers handed over before
    // the partner's RESET reached us must not reach the partner at all.
    always @(posedge aclk) begin
      if (!arst_n[side]) begin
        req_limit[side] <= sent_last[side*CLIENTS+2];
        own_reset_cycle[side] <= cycle;
      end
      if (reg_flush[side]) begin
        flush_cycle[side] <= cycle;
        resp_limit[side] <= (reg_in_valid[side] && reg_in_ready[side]) ? src_serial[side][2] :
            sent_last[side*CLIENTS+2];
      end
      if (reg_out_valid[side] && reg_out_ready[side] &&
          int'(reg_out_msg[side][47:40]) == (1 - side) * CLIENTS + 2) begin
        logic [5:0] op;
        int serial;
        op = reg_out_msg[side][MSG_W-1-:6];
        serial = int'(reg_out_msg[side][31:0]);
        if (reg_seen.exists(side * 1_000_000 + serial)) reg_seen[side*1_000_000+serial]++;
        else reg_seen[side*1_000_000+serial] = 1;
        if (op == OP_REG_RESP && serial <= resp_limit[1-side]) begin
          $display("ERROR side %0d: REG_RESP %0d delivered after the RESET that voided it, cycle %0d",
                   side, serial, cycle);
          errors++;
          stale_errors++;
        end
        if ((op == OP_REG_RD || op == OP_REG_WR) && serial <= req_limit[1-side] &&
            flush_cycle[side] > own_reset_cycle[1-side] && cycle > flush_cycle[side]) begin
          $display("ERROR side %0d: request %0d from before the partner's reset delivered at cycle %0d",
                   side, serial, cycle);
          errors++;
          stale_errors++;
        end
      end
    end

    // No transfer is taken while a side is in reset
    always @(posedge aclk) begin
      if (cycle > 2 && !arst_n[side] && ((pwr_in_valid[side] && pwr_in_ready[side]) ||
                            (reg_in_valid[side] && reg_in_ready[side]) ||
                            pwr_out_valid[side] || reg_out_valid[side])) begin
        $display("ERROR side %0d: transfer during reset at cycle %0d", side, cycle);
        errors++;
      end
    end
  end

  // A frame with its CRC-8 appended divides by x^8 + x^2 + x + 1 without
  // remainder, because the CRC starts from 0. Long division here rather than
  // the shift register of cd_sbd_crc, so that a wrong polynomial shared by both
  // ends cannot pass.
  function automatic logic [7:0] frame_remainder(logic [63:0] frame);
    logic [8:0] rest = '0;
    for (int i = 63; i >= 0; i--) begin
      rest = {rest[7:0], frame[i]};
      if (rest[8]) rest ^= 9'h107;
    end
    return rest[7:0];
  endfunction

  // Deliveries on side `side` come from stream (1 - side) * 3 + client
  task automatic check_delivery(int client, int side, logic [MSG_W-1:0] msg);
    int stream = (1 - side) * CLIENTS + client;
    int serial = int'(msg[31:0]);
    int tag = int'(msg[47:40]);
    logic [5:0] op = msg[MSG_W-1-:6];
    bit op_ok;
    case (client)
      0: op_ok = (op >= 6'h03) && (op <= 6'h06);
      1: op_ok = (op >= 6'h08) && (op <= 6'h0C);
      default: op_ok = (op >= 6'h0D) && (op <= 6'h0F);
    endcase
    if (!op_ok || tag != stream) begin
      $display("ERROR side %0d client %0d: message %h routed to the wrong client", side, client,
               msg);
      errors++;
    end else if (serial == rx_last[stream] + 1) begin
      rx_last[stream] = serial;
      rx_count[stream]++;
    end else if (cycle <= relax_until[stream] && serial >= rx_last[stream]) begin
      // A reset may lose messages in flight or repeat the one outstanding
      rx_last[stream] = serial;
      rx_count[stream]++;
    end else begin
      $display("ERROR stream %0d: serial %0d after %0d at cycle %0d", stream, serial,
               rx_last[stream], cycle);
      errors++;
    end
  endtask

  // The ACK notice names a TRAIN_REQ of our own that the partner passed on,
  // once
  task automatic check_taken(int side, logic [MSG_W-1:0] msg);
    int serial = int'(msg[31:0]);
    taken_count[side]++;
    if (int'(msg[47:40]) != side * CLIENTS || !req_taken[side].exists(serial) ||
        req_taken[side][serial] != msg[47:0]) begin
      $display("ERROR side %0d: ACK notice %h for no TRAIN_REQ the partner took, cycle %0d", side,
               msg, cycle);
      errors++;
    end else if (taken_seen[side].exists(serial)) begin
      $display("ERROR side %0d: second ACK notice for TRAIN_REQ %0d at cycle %0d", side, serial,
               cycle);
      errors++;
    end
    taken_seen[side][serial] = 1;
  endtask

  // Reset one side: both domains, or the link domain alone
  task automatic reset_side(int side, bit link_only);
    int hold = $urandom_range(60, 4);
    $display("[%0d] reset of side %0d %s", cycle, side, link_only ? "link domain" : "both domains");
    // A link-domain reset only touches the cd_trn streams
    for (int client = 0; client < CLIENTS; client++) begin
      if (!link_only || client == 0) begin
        relax_until[side*CLIENTS+client] = cycle + hold + RELAX_CYCLES;
        relax_until[(1-side)*CLIENTS+client] = cycle + hold + RELAX_CYCLES;
        sent_at_reset[side*CLIENTS+client] = sent_last[side*CLIENTS+client];
        sent_at_reset[(1-side)*CLIENTS+client] = sent_last[(1-side)*CLIENTS+client];
      end
    end
    ld_expect[1-side] = 1;
    ld_relax_until[1-side] = cycle + hold + RELAX_CYCLES;
    step_limit[side].push_back(sent_last[side*CLIENTS]);
    step_cycle[side].push_back(cycle);
    await_answer[side] = 1'b1;
    answer_reset_cycle[side] = cycle;
    // Our own reset voids what we still owed the partner
    if (await_answer[1-side]) begin
      await_answer[1-side] = 1'b0;
      answer_limit[1-side] = sent_last[side*CLIENTS];
    end
    // Assert between aclk edges, where a reset that reaches aclk flops
    // without a synchronizer would show
    #($urandom_range(9900, 100));
    if (link_only) lrst_in_n[side] = 1'b0;
    else arst_in_n[side] = 1'b0;
    repeat (hold) @(posedge aclk);
    #1300;
    lrst_in_n[side] = 1'b1;
    arst_in_n[side] = 1'b1;
    resets_done++;
    if (!link_only) begin
      int waited = 0;
      while (!sbd_up[side] && waited < UP_LIMIT) begin
        @(posedge aclk);
        waited++;
      end
      if (!sbd_up[side]) begin
        $display("ERROR side %0d: sbd_up did not rise after reset", side);
        errors++;
      end
    end
  endtask

  // Directed case: one register message from the random-free source
  task automatic direct_send(int side, logic [5:0] op, output int serial);
    int waited = 0;
    serial = 0;
    direct_op[side] = op;
    direct_asked[side]++;
    forever begin
      @(negedge aclk);
      if (reg_in_valid[side] && reg_in_ready[side]) begin
        serial = int'(reg_in_msg[side][31:0]);
        break;
      end
      if (waited++ > UP_LIMIT) begin
        $display("ERROR side %0d: register message %0d not taken", side, serial);
        errors++;
        break;
      end
    end
    @(posedge aclk);
  endtask

  function automatic int seen(int side, int serial);
    return reg_seen.exists(side * 1_000_000 + serial) ? reg_seen[side*1_000_000+serial] : 0;
  endfunction

  task automatic expect_seen(int side, int serial, int times, string what);
    if (seen(side, serial) != times) begin
      $display("ERROR side %0d: %s (serial %0d) delivered %0d times, expected %0d", side, what,
               serial, seen(side, serial), times);
      errors++;
    end
  endtask

  // Side 0 is reset while side 1 owes it an answer, and while side 1 still
  // queues side 0's messages in both orders of request and answer
  task automatic stale_reg();
    int answer;
    int later;
    int first;
    int second;
    int waited;
    reg_direct = 1'b1;
    // B's client is ready only while offered a message, so cd_sbd must pop
    // a stale request by itself
    reg_sink_on_valid[1] = 1'b1;
    direct_send(1, OP_REG_RESP, answer);
    repeat ($urandom_range(150, 5)) @(posedge aclk);
    reset_side(0, 1'b0);
    repeat (8000) @(posedge aclk);
    expect_seen(0, answer, 0, "answer outstanding at the partner's reset");
    direct_send(1, OP_REG_RESP, later);
    repeat (2000) @(posedge aclk);
    expect_seen(0, later, 1, "answer after the partner's reset");

    for (int order = 0; order < 2; order++) begin
      reg_sink_hold[1] = 1'b1;
      direct_send(0, (order == 0) ? OP_REG_RESP : OP_REG_RD, first);
      direct_send(0, (order == 0) ? OP_REG_WR : OP_REG_RESP, second);
      waited = 0;
      while (g_side[1].u_sbd.sbd_reg_count != 2 && waited++ < UP_LIMIT) @(posedge aclk);
      if (g_side[1].u_sbd.sbd_reg_count != 2) begin
        $display("ERROR side 1: queue holds %0d messages, expected 2",
                 g_side[1].u_sbd.sbd_reg_count);
        errors++;
      end
      reset_side(0, 1'b0);
      repeat ($urandom_range(200)) @(posedge aclk);
      reg_sink_hold[1] = 1'b0;
      repeat (2000) @(posedge aclk);
      expect_seen(1, (order == 0) ? first : second, 1, "answer queued at the partner's reset");
      expect_seen(1, (order == 0) ? second : first, 0, "request queued at the partner's reset");
    end

    // A request that B's client takes in the cycle of A's RESET is not counted
    // as stale, so the next request still gets through
    reg_sink_hold[1] = 1'b1;
    reg_sink_at_flush[1] = 1'b1;
    direct_send(0, OP_REG_WR, first);
    waited = 0;
    while (g_side[1].u_sbd.sbd_reg_count != 1 && waited++ < UP_LIMIT) @(posedge aclk);
    reset_side(0, 1'b0);
    repeat (100) @(posedge aclk);
    reg_sink_at_flush[1] = 1'b0;
    reg_sink_hold[1] = 1'b0;
    expect_seen(1, first, 1, "request taken in the cycle of the partner's RESET");
    direct_send(0, OP_REG_WR, second);
    repeat (2000) @(posedge aclk);
    expect_seen(1, second, 1, "request after one taken in the cycle of the partner's RESET");
  endtask

  // First wire frame of side with opcode op that starts at or after from
  function automatic int find_frame(int side, logic [5:0] op, int from, int serial = -1);
    foreach (wire_log[side][i]) begin
      if (wire_log[side][i].op == op && wire_log[side][i].start >= from &&
          (serial < 0 || wire_log[side][i].serial == serial))
        return i;
    end
    return -1;
  endfunction

  // The partner's ACK of a TRAIN_REQ its link domain took reaches our cd_trn
  // as a notice. Then side 1's link domain is reset while its wire carries a
  // PWR frame, and side 0's TRAIN_REQ arrives after the reset: side 1 must
  // not acknowledge it before its LINK_DOWN has started on the wire, and
  // side 0 must get no notice for it.
  task automatic ack_order();
    int first;
    int second;
    int waited;
    int req;
    int busy;
    int link_down;
    int notices_before;

    first = src_serial[0][0];
    trn_direct_asked[0]++;
    waited = 0;
    while (!taken_seen[0].exists(first) && waited++ < UP_LIMIT) @(posedge aclk);
    if (!taken_seen[0].exists(first)) begin
      $display("ERROR side 0: no ACK notice for TRAIN_REQ %0d that side 1 took", first);
      errors++;
    end
    repeat (3000) @(posedge aclk);

    notices_before = taken_count[0];
    second = src_serial[0][0];
    pwr_direct_asked[1]++;
    trn_direct_asked[0]++;
    waited = 0;
    while (!(g_side[0].u_sbd.sbd_tx_fire && g_side[0].u_sbd.sbd_send_data &&
             g_side[0].u_sbd.sbd_out_op == OP_TRAIN_REQ) && waited++ < UP_LIMIT)
      @(posedge aclk);
    reset_side(1, 1'b1);
    repeat (8000) @(posedge aclk);

    req = find_frame(0, OP_TRAIN_REQ, 0, second);
    busy = find_frame(1, 6'h09, 0);
    link_down = find_frame(1, OP_LINK_DOWN, link_reset_cycle[1]);
    if (req < 0 || busy < 0 || link_down < 0 ||
        wire_log[0][req].finish <= link_reset_cycle[1] ||
        wire_log[1][busy].start >= link_reset_cycle[1] ||
        wire_log[1][link_down].start <= wire_log[0][req].finish) begin
      $display("ERROR the TRAIN_REQ did not arrive after side 1's reset while its wire was busy");
      errors++;
    end else begin
      $display("side 1 reset at %0d, TRAIN_REQ %0d ends at %0d, LINK_DOWN starts at %0d",
               link_reset_cycle[1], second, wire_log[0][req].finish,
               wire_log[1][link_down].start);
      foreach (wire_log[1][i]) begin
        if (wire_log[1][i].op == OP_ACK && wire_log[1][i].acked == OP_TRAIN_REQ &&
            wire_log[1][i].start > wire_log[0][req].finish &&
            wire_log[1][i].start < wire_log[1][link_down].start) begin
          $display("ERROR side 1: ACK of the dropped TRAIN_REQ at %0d, ahead of LINK_DOWN at %0d",
                   wire_log[1][i].start, wire_log[1][link_down].start);
          errors++;
        end
      end
    end
    if (taken_seen[0].exists(second) || ld_seen[0] == 0) begin
      $display("ERROR side 0: notice for TRAIN_REQ %0d that side 1 dropped, LINK_DOWN seen %0d",
               second, ld_seen[0]);
      errors++;
    end
  endtask

  // OFF holds one side's link domain in reset while the partner's cd_trn hands
  // over a TRAIN_REQ. The held side must not acknowledge it, so the partner
  // gets no ACK notice until the request has reached the held side's cd_trn
  // queue after the release. Half the rounds release the hold just before a
  // retry of the frame ends, so that it arrives while the reset is still
  // leaving the link domain.
  task automatic off_hold();
    int worst = 0;
    int held_frames = 0;
    for (int round = 0; round < 8; round++) begin
      int side = round % 2;
      int other = 1 - side;
      int serial;
      int waited;
      int released;
      int ld_before;
      ld_before = ld_seen[other];
      lnk_hold[side] = 1'b1;
      waited = 0;
      while (!lnk_in_reset[side] && waited++ < 100) @(posedge aclk);
      repeat ($urandom_range(300)) @(posedge aclk);
      serial = src_serial[other][0];
      trn_direct_asked[other]++;
      if (round >= 4) begin
        // Release so that the second transmission ends within a few cycles
        // of the hold falling
        int fires = 0;
        waited = 0;
        while (fires < 2 && waited++ < UP_LIMIT) begin
          @(posedge aclk);
          if (req_fire[other]) fires++;
        end
        repeat (256 - $urandom_range(8)) @(posedge aclk);
      end else begin
        repeat ($urandom_range(4000, 500)) @(posedge aclk);
      end
      if (sent_waiting[other]) held_frames++;
      lnk_hold[side] = 1'b0;
      waited = 0;
      while (lnk_in_reset[side] && waited++ < 100) @(posedge aclk);
      released = cycle;
      waited = 0;
      while (!taken_seen[other].exists(serial) && waited++ < UP_LIMIT) @(posedge aclk);
      if (!taken_seen[other].exists(serial) || !req_push_cycle[other].exists(serial)) begin
        $display("ERROR side %0d: TRAIN_REQ %0d did not reach side %0d after its OFF hold",
                 other, serial, side);
        errors++;
      end else begin
        $display("round %0d: side %0d released at %0d, TRAIN_REQ %0d of side %0d queued at %0d",
                 round, side, released, serial, other, req_push_cycle[other][serial]);
        if (req_push_cycle[other][serial] < released) begin
          $display("ERROR side %0d: TRAIN_REQ %0d queued before the release", side, serial);
          errors++;
        end
        if (req_push_cycle[other][serial] - released > worst)
          worst = req_push_cycle[other][serial] - released;
      end
      if (ld_seen[other] != ld_before) begin
        $display("ERROR side %0d: LINK_DOWN delivered for an OFF hold of side %0d", other, side);
        errors++;
      end
      repeat (3000) @(posedge aclk);
    end
    $display("TRAIN_REQ outstanding at %0d of 8 releases, queued at most %0d cycles after a release",
             held_frames, worst);
  endtask

  // Side 1's link domain is reset while its TRAIN_REQ is on the wire and side
  // 0 has not taken it, because side 0's cd_trn queue is full. Side 0 must
  // take exactly one LINK_DOWN for the reset.
  task automatic link_down_once();
    for (int round = 0; round < 4; round++) begin
      int ld_before;
      int waited;
      trn_sink_hold[0] = 1'b1;
      trn_direct_asked[1] += 5;
      waited = 0;
      while (!(g_side[1].u_sbd.sbd_retry_due && g_side[1].u_sbd.sbd_out_op == OP_TRAIN_REQ) &&
             waited++ < UP_LIMIT)
        @(posedge aclk);
      if (waited >= UP_LIMIT) begin
        $display("ERROR side 1: no retry of a TRAIN_REQ that side 0 had no room for");
        errors++;
      end
      repeat ($urandom_range(200)) @(posedge aclk);
      ld_before = ld_seen[0];
      reset_side(1, 1'b1);
      repeat ($urandom_range(4000, 500)) @(posedge aclk);
      trn_sink_hold[0] = 1'b0;
      repeat (12000) @(posedge aclk);
      $display("round %0d: side 0 took %0d LINK_DOWN for the reset", round, ld_seen[0] - ld_before);
      if (ld_seen[0] - ld_before != 1) begin
        $display("ERROR side 0: %0d LINK_DOWN delivered for one link reset of side 1",
                 ld_seen[0] - ld_before);
        errors++;
      end
    end
  endtask

  // Training traffic only, with a slow cd_trn sink on both sides so that
  // frames queue, and step ends and link resets of either side in between
  task automatic stale_trn();
    int round = 0;
    trn_only = 1'b1;
    step_cap = 1'b1;
    trn_sink_pml = 15;
    ld_first_check = 1'b1;
    traffic_on = 1'b1;
    wire_errors_on = 1'b1;
    while (round < 60 && src_serial[0][0] < messages - 8 && src_serial[1][0] < messages - 8) begin
      int side = $urandom_range(1);
      repeat ($urandom_range(6000, 800)) @(posedge aclk);
      if ($urandom_range(3) == 0) begin
        reset_side(side, 1'b1);
      end else begin
        @(posedge lclk[side]);
        steps_asked[side]++;
      end
      round++;
    end
    trn_sink_pml = -1;
    step_cap = 1'b0;
    $display("step ends handed over: side 0 %0d, side 1 %0d, frames replaced by opcode zero %0d",
             steps_done[0], steps_done[1], void_frames);
    if (steps_done[0] == 0 || steps_done[1] == 0 || resets_done == 0 || void_frames == 0) begin
      $display("ERROR no step end or no link reset on one side");
      errors++;
    end
  endtask

  // Watchdog
  initial begin
    int limit_cycles = 4_000_000;
    @(posedge aclk);
    while (cycle < limit_cycles) @(posedge aclk);
    $display("ERROR watchdog expired at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string test_name = "random";
    int drain;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("MESSAGES=%d", messages));
    void'($value$plusargs("SINK_PML=%d", sink_pml));
    void'($urandom(seed));
    for (int s = 0; s < STREAMS; s++) begin
      sent_last[s] = 0;
      sent_at_reset[s] = 0;
      rx_last[s] = 0;
      rx_count[s] = 0;
      // Both RESET frames of the bring-up reach cd_trn as LINK_DOWN, and
      // training messages are dropped until the source has answered
      relax_until[s] = (s % CLIENTS == 0) ? RELAX_CYCLES : 0;
    end
    for (int side = 0; side < 2; side++) begin
      ld_expect[side] = 0;
      ld_relax_until[side] = UP_LIMIT;
      ld_seen[side] = 0;
      req_frames[side] = 0;
      req_pulses[side] = 0;
      crc_frames[side] = 0;
      wire_err_count[side] = 0;
      err_pulses[side] = 0;
      reg_lost_pulses[side] = 0;
      answer_owed[side] = 0;
      steps_asked[side] = 0;
      steps_done[side] = 0;
      step_msgs[side] = 0;
      await_answer[side] = 1'b0;
      answer_limit[side] = 0;
      answer_reset_cycle[side] = 0;
      link_reset_cycle[side] = 0;
      req_limit[side] = 0;
      resp_limit[side] = 0;
      own_reset_cycle[side] = 0;
      flush_cycle[side] = 0;
      direct_asked[side] = 0;
      direct_op[side] = OP_REG_RESP;
      reg_sink_hold[side] = 1'b0;
      reg_sink_at_flush[side] = 1'b0;
      reg_sink_on_valid[side] = 1'b0;
      for (int client = 0; client < CLIENTS; client++) src_serial[side][client] = 1;
    end
    $display("tb_cd_sbd: test %s seed %0d messages %0d", test_name, seed, messages);

    // Assertions wait for the first reset, because flops start from random
    // values and a reset that is already low at time zero has no edge
    $assertoff;
    // Bring-up: both links must come up on their own
    #500;
    arst_in_n = 2'b00;
    lrst_in_n = 2'b00;
    repeat (3) @(posedge aclk);
    #1300;
    arst_in_n = 2'b11;
    lrst_in_n = 2'b11;
    $asserton;
    while (sbd_up != 2'b11 && cycle < UP_LIMIT) @(posedge aclk);
    if (sbd_up != 2'b11) begin
      $display("ERROR sbd_up did not rise after the first reset");
      errors++;
    end

    if (test_name == "stale_reg") begin
      stale_reg();
      $display("resets %0d, stale deliveries %0d, cycles %0d", resets_done, stale_errors, cycle);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    if (test_name == "stale_trn") stale_trn();

    if (test_name == "off_hold" || test_name == "link_down_once") begin
      if (test_name == "off_hold") off_hold();
      else link_down_once();
      $display("ACK notices: side 0 %0d, side 1 %0d, LINK_DOWN seen %0d and %0d, cycles %0d",
               taken_count[0], taken_count[1], ld_seen[0], ld_seen[1], cycle);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    if (test_name == "ack_order") begin
      ack_order();
      $display("ACK notices: side 0 %0d, side 1 %0d, cycles %0d", taken_count[0], taken_count[1],
               cycle);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    // Traffic with wire errors and resets
    traffic_on = 1'b1;
    wire_errors_on = (test_name != "clean") && (test_name != "stale_trn");
    if (test_name == "random") begin
      for (int round = 0; round < 4; round++) begin
        repeat ($urandom_range(60000, 25000)) @(posedge aclk);
        reset_side($urandom_range(1), $urandom_range(1));
      end
    end
    // Auxiliary resets only, so that many RESET frames meet an outstanding
    // frame of every client
    if (test_name == "aux_resets") begin
      for (int round = 0; round < 12; round++) begin
        repeat ($urandom_range(30000, 10000)) @(posedge aclk);
        reset_side($urandom_range(1), 1'b0);
      end
    end

    // Drain: sources finish, no more resets
    drain = 0;
    while (drain < 3_000_000) begin
      bit all_sent;
      all_sent = 1'b1;
      for (int s = 0; s < STREAMS; s++) begin
        if (trn_only && s % CLIENTS != 0) continue;
        if (src_serial[s/CLIENTS][s%CLIENTS] <= messages ||
            (rx_last[s] != sent_last[s] && sent_last[s] != sent_at_reset[s]))
          all_sent = 1'b0;
      end
      if (all_sent) break;
      @(posedge aclk);
      drain++;
    end
    wire_errors_on = 1'b0;
    repeat (2000) @(posedge aclk);

    for (int s = 0; s < STREAMS; s++) begin
      if (trn_only && s % CLIENTS != 0) continue;
      $display("stream %0d: sent %0d, last accepted %0d, delivered %0d, last delivered %0d", s,
               src_serial[s/CLIENTS][s%CLIENTS] - 1, sent_last[s], rx_count[s], rx_last[s]);
      // Messages taken before the last reset may have died with it
      if (sent_last[s] != messages ||
          (rx_last[s] != sent_last[s] && sent_last[s] != sent_at_reset[s])) begin
        $display("ERROR stream %0d: last delivered %0d, expected %0d", s, rx_last[s], messages);
        errors++;
      end
    end
    for (int side = 0; side < 2; side++) begin
      $display("side %0d: wire errors %0d, error pulses %0d, LINK_DOWN seen %0d, register losses %0d",
               side, wire_err_count[side], err_pulses[side], ld_seen[side], reg_lost_pulses[side]);
      if (ld_expect[side] != 0) begin
        $display("ERROR side %0d: partner reset but no LINK_DOWN delivered", side);
        errors++;
      end
      $display("side %0d: %0d PWR_REQ frames on the wire, %0d start pulses", side,
               req_frames[side], req_pulses[side]);
      if ((req_frames[side] == 0 && !trn_only) || req_pulses[side] != req_frames[side]) begin
        $display("ERROR side %0d: PWR_REQ frames and start pulses differ", side);
        errors++;
      end
      $display("side %0d: %0d frames on the wire checked against the CRC-8, %0d ACK notices",
               side, crc_frames[side], taken_count[side]);
      if (crc_frames[side] == 0) begin
        $display("ERROR side %0d: no frame decoded from the transmit wires", side);
        errors++;
      end
    end
    if (sbd_up != 2'b11) begin
      $display("ERROR sbd_up low at the end");
      errors++;
    end
    $display("resets %0d, stale training frames %0d, frames ahead of LINK_DOWN %0d, cycles %0d",
             resets_done, stale_trn_errors, ld_first_errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
