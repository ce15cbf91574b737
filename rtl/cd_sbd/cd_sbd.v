// Sideband link on aclk. Client messages are sent one at a time as checked
// frames, each held until the partner acknowledges its sequence bit and sent
// again after a timeout. A RESET frame opens the link after our own reset, and
// a LINK_DOWN frame follows every reset of our link domain. Received frames
// are routed to cd_trn (across an asynchronous FIFO), cd_pwr or cd_reg by
// opcode, and are acknowledged only once their client queue has room.
// Training frames are dropped once the training step that formed them has
// ended: cd_trn marks each step end in its message stream, and a reset of the
// link domain or a link-down notice from the partner ends the step here.
// The partner's ACK of our TRAIN_REQ goes to cd_trn as a notice in line with
// the received frames, and an ACK of a training frame we dropped waits until
// the partner has our LINK_DOWN. While OFF holds the link domain in reset,
// training frames are not acknowledged at all.

module cd_sbd #(
    parameter integer MSG_W = 54
) (
    input  wire             aclk,
    input  wire             arst_n,
    input  wire             lclk,
    input  wire             lrst_n,
    input  wire             lnk_in_reset,
    input  wire             pwr_lnk_hold,
    output wire             sb_tx_clk,
    output wire             sb_tx_data,
    input  wire             sb_rx_clk,
    input  wire             sb_rx_data,
    output wire             sbd_trn_valid,
    output wire [MSG_W-1:0] sbd_trn_msg,
    input  wire             trn_sbd_ready,
    input  wire             trn_sbd_valid,
    input  wire [MSG_W-1:0] trn_sbd_msg,
    output wire             sbd_trn_ready,
    output wire             sbd_pwr_valid,
    output wire [MSG_W-1:0] sbd_pwr_msg,
    input  wire             pwr_sbd_ready,
    input  wire             pwr_sbd_valid,
    input  wire [MSG_W-1:0] pwr_sbd_msg,
    output wire             sbd_pwr_ready,
    output wire             sbd_reg_valid,
    output wire [MSG_W-1:0] sbd_reg_msg,
    input  wire             reg_sbd_ready,
    input  wire             reg_sbd_valid,
    input  wire [MSG_W-1:0] reg_sbd_msg,
    output wire             sbd_reg_ready,
    output wire             sbd_pwr_busy,
    output wire             sbd_pwr_req_start,
    output wire [      1:0] sbd_pwr_lost,
    output wire             sbd_up,
    output wire             sbd_reg_err,
    output wire             sbd_reg_lost,
    output wire             sbd_reg_flush
);

  `include "cd_msg_defs.vh"

  localparam integer OP_W = 6;
  localparam integer RETRY_CYCLES = 1536;
  localparam integer RETRY_W = 11;
  localparam integer CLIENT_DEPTH = 2;
  localparam integer CLIENT_CNT_W = 2;
  localparam integer TRN_FIFO_ADDR_W = 2;
  localparam integer TRN_DEPTH = 4;
  localparam integer TRN_CNT_W = 3;
  localparam [OP_W-1:0] OP_VOID = 6'h00;

  // Link-domain crossing
  wire                    sbd_lnk_rst_n;
  wire                    sbd_trn_in_valid;
  wire [       MSG_W-1:0] sbd_trn_in_msg;
  wire                    sbd_trn_in_take;
  wire                    sbd_trn_out_push;
  wire [       MSG_W-1:0] sbd_trn_out_msg;
  wire                    sbd_trn_out_room;

  // Training frames on aclk
  wire                    sbd_trn_in_mark;
  wire                    sbd_trn_q_push;
  wire                    sbd_trn_q_room;
  wire                    sbd_trn_q_valid;
  wire                    sbd_trn_q_take;
  wire [       MSG_W-1:0] sbd_trn_q_msg;
  wire [   TRN_CNT_W-1:0] sbd_trn_q_count;
  wire                    sbd_trn_q_stale;
  wire                    sbd_trn_q_ready;
  reg  [   TRN_CNT_W-1:0] sbd_trn_stale_q;
  reg  [   TRN_CNT_W-1:0] sbd_trn_loss_q;
  wire                    sbd_trn_notice;
  wire                    sbd_trn_drop;
  wire                    sbd_trn_refused;
  wire                    sbd_trn_held;
  wire                    sbd_trn_sent;
  wire                    sbd_lnk_reset_rise;
  reg                     sbd_trn_taken_q;
  reg  [ CD_SB_PAY_W-1:0] sbd_trn_taken_pay;
  wire                    sbd_trn_taken;

  // Client delivery queues
  wire                    sbd_pwr_push;
  wire                    sbd_pwr_room;
  wire                    sbd_reg_push;
  wire                    sbd_reg_room;
  wire [CLIENT_CNT_W-1:0] sbd_reg_count;
  wire                    sbd_reg_head_valid;
  wire                    sbd_reg_head_take;
  wire                    sbd_reg_head_stale;
  reg  [CLIENT_CNT_W-1:0] sbd_reg_stale_q;
  // verilator lint_off UNUSEDSIGNAL
  // This queue's occupancy is only watched by the checker.
  wire [CLIENT_CNT_W-1:0] sbd_pwr_count;
  // verilator lint_on UNUSEDSIGNAL

  // Serializer and receiver
  wire                    sbd_tx_valid;
  wire                    sbd_tx_ready;
  wire [            63:0] sbd_tx_frame;
  wire [            55:0] sbd_tx_body;
  wire [             7:0] sbd_tx_crc;
  wire                    sbd_tx_fire;
  wire                    sbd_rx_valid;
  wire [            63:0] sbd_rx_frame;
  wire                    sbd_rx_abort;
  wire [             7:0] sbd_rx_crc;

  // Received frame fields
  wire [        OP_W-1:0] sbd_rx_op;
  wire                    sbd_rx_seq;
  wire [ CD_SB_PAY_W-1:0] sbd_rx_pay;
  wire                    sbd_rx_good;
  wire                    sbd_rx_crc_err;
  wire                    sbd_rx_is_ack;
  wire                    sbd_rx_is_reset;
  wire                    sbd_rx_is_data;
  wire                    sbd_rx_to_trn;
  wire                    sbd_rx_to_pwr;
  wire                    sbd_rx_to_reg;
  wire                    sbd_rx_room;
  wire                    sbd_rx_new;
  wire                    sbd_rx_dup;
  wire                    sbd_rx_ack_match;

  // Link state
  reg                     sbd_up_q;
  reg                     sbd_tx_seq;
  reg                     sbd_rx_exp;
  reg                     sbd_out_valid;
  reg                     sbd_out_send;
  reg                     sbd_out_pwr;
  reg                     sbd_out_trn;
  reg                     sbd_out_sent;
  reg                     sbd_down_wait;
  reg  [        OP_W-1:0] sbd_out_op;
  reg  [ CD_SB_PAY_W-1:0] sbd_out_pay;
  reg  [     RETRY_W-1:0] sbd_retry_timer;
  wire                    sbd_retry_due;
  reg                     sbd_ack_pending;
  reg                     sbd_ack_seq;
  reg  [        OP_W-1:0] sbd_ack_op;
  reg                     sbd_ack_hold;
  wire                    sbd_ack_wait;
  wire                    sbd_rx_dropped;
  reg                     sbd_lnk_off_q;
  wire                    sbd_lnk_off;
  wire                    sbd_rx_off_wait;
  reg                     sbd_down_unsent;
  reg                     sbd_lnk_reset_prev;
  reg                     sbd_link_down_pending;
  reg                     sbd_trn_down_pending;
  reg                     sbd_err_q;
  reg  [             1:0] sbd_lost_q;
  reg                     sbd_reg_lost_q;
  wire                    sbd_reg_req_held;
  wire                    sbd_reg_resp_owed;
  wire                    sbd_send_ack;
  wire                    sbd_send_data;
  wire                    sbd_load;
  wire                    sbd_load_link_down;
  wire                    sbd_load_trn;
  wire                    sbd_load_pwr;
  wire                    sbd_load_reg;
  wire [       MSG_W-1:0] sbd_load_msg;

  assign sbd_up        = sbd_up_q;
  assign sbd_pwr_busy  = sbd_out_valid & sbd_out_pwr;
  assign sbd_pwr_lost  = sbd_lost_q;
  assign sbd_reg_err   = sbd_err_q;
  assign sbd_reg_lost  = sbd_reg_lost_q;
  assign sbd_reg_flush = sbd_rx_is_reset;

  // Link-domain crossing, held in reset with the link domain. lnk_in_reset
  // comes from a flop that is itself reset by arst_n, so the AND cannot glitch.
  assign sbd_lnk_rst_n = arst_n & ~lnk_in_reset;

  cd_async_fifo #(
      .WIDTH              (MSG_W),
      .ADDR_W             (TRN_FIFO_ADDR_W),
      .CROSS_RESET_CLOCKED(1)
  ) u_trn_in_fifo (
      .wclk     (lclk),
      .wrst_n   (lrst_n),
      .in_valid (trn_sbd_valid),
      .in_ready (sbd_trn_ready),
      .in_data  (trn_sbd_msg),
      .rclk     (aclk),
      .rrst_n   (sbd_lnk_rst_n),
      .out_valid(sbd_trn_in_valid),
      .out_ready(sbd_trn_in_take),
      .out_data (sbd_trn_in_msg)
  );

  cd_async_fifo #(
      .WIDTH              (MSG_W),
      .ADDR_W             (TRN_FIFO_ADDR_W),
      .CROSS_RESET_CLOCKED(1)
  ) u_trn_out_fifo (
      .wclk     (aclk),
      .wrst_n   (sbd_lnk_rst_n),
      .in_valid (sbd_trn_out_push),
      .in_ready (sbd_trn_out_room),
      .in_data  (sbd_trn_out_msg),
      .rclk     (lclk),
      .rrst_n   (lrst_n),
      .out_valid(sbd_trn_valid),
      .out_ready(trn_sbd_ready),
      .out_data (sbd_trn_msg)
  );

  // cd_trn messages leave the crossing at once, so that a step end behind
  // them is seen while they still wait here
  cd_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(TRN_DEPTH)
  ) u_trn_fifo (
      .clk      (aclk),
      .rst_n    (sbd_lnk_rst_n),
      .in_valid (sbd_trn_q_push),
      .in_ready (sbd_trn_q_room),
      .in_data  (sbd_trn_in_msg),
      .out_valid(sbd_trn_q_valid),
      .out_ready(sbd_trn_q_take),
      .out_data (sbd_trn_q_msg),
      .count    (sbd_trn_q_count)
  );

  // Delivery queues for the aclk clients
  cd_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(CLIENT_DEPTH)
  ) u_pwr_fifo (
      .clk      (aclk),
      .rst_n    (arst_n),
      .in_valid (sbd_pwr_push),
      .in_ready (sbd_pwr_room),
      .in_data  ({sbd_rx_op, sbd_rx_pay}),
      .out_valid(sbd_pwr_valid),
      .out_ready(pwr_sbd_ready),
      .out_data (sbd_pwr_msg),
      .count    (sbd_pwr_count)
  );

  cd_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(CLIENT_DEPTH)
  ) u_reg_fifo (
      .clk      (aclk),
      .rst_n    (arst_n),
      .in_valid (sbd_reg_push),
      .in_ready (sbd_reg_room),
      .in_data  ({sbd_rx_op, sbd_rx_pay}),
      .out_valid(sbd_reg_head_valid),
      .out_ready(sbd_reg_head_take),
      .out_data (sbd_reg_msg),
      .count    (sbd_reg_count)
  );

  // Wires
  cd_sbd_tx u_tx (
      .aclk      (aclk),
      .arst_n    (arst_n),
      .tx_valid  (sbd_tx_valid),
      .tx_ready  (sbd_tx_ready),
      .tx_frame  (sbd_tx_frame),
      .sb_tx_clk (sb_tx_clk),
      .sb_tx_data(sb_tx_data)
  );

  cd_sbd_rx u_rx (
      .aclk      (aclk),
      .arst_n    (arst_n),
      .sb_rx_clk (sb_rx_clk),
      .sb_rx_data(sb_rx_data),
      .rx_valid  (sbd_rx_valid),
      .rx_frame  (sbd_rx_frame),
      .rx_abort  (sbd_rx_abort)
  );

  cd_sbd_crc u_tx_crc (
      .crc_data (sbd_tx_body),
      .crc_value(sbd_tx_crc)
  );

  cd_sbd_crc u_rx_crc (
      .crc_data (sbd_rx_frame[63:8]),
      .crc_value(sbd_rx_crc)
  );

  // Frame to send: a pending ACK goes ahead of the outstanding frame. The ACK
  // of a training frame dropped after our link reset waits until the partner
  // has taken our LINK_DOWN, because the partner reads that ACK as its request
  // taken by our link domain.
  assign sbd_ack_wait = sbd_ack_hold & (sbd_down_unsent | sbd_down_wait);
  assign sbd_send_ack = sbd_ack_pending & ~sbd_ack_wait;
  assign sbd_send_data = ~sbd_send_ack & sbd_out_valid & sbd_out_send;
  assign sbd_tx_valid = sbd_send_ack | sbd_send_data;
  assign sbd_tx_fire = sbd_tx_valid & sbd_tx_ready;
  assign sbd_tx_body   = sbd_send_ack ?
      {CD_SB_ACK, sbd_ack_seq, 1'b0, {(CD_SB_PAY_W - OP_W) {1'b0}}, sbd_ack_op} :
      {sbd_out_op, sbd_tx_seq, 1'b0, sbd_out_pay};
  assign sbd_tx_frame = {sbd_tx_body, sbd_tx_crc};

  // cd_pwr times the partner's answer from the first bit of PWR_REQ on the
  // wire, which follows this pulse by one cycle. Every transmission pulses.
  assign sbd_pwr_req_start = sbd_tx_fire & sbd_send_data & (sbd_out_op == CD_SB_PWR_REQ);

  // Received frame decode
  assign sbd_rx_op = sbd_rx_frame[CD_SB_OP_LSB+:OP_W];
  assign sbd_rx_seq = sbd_rx_frame[CD_SB_SEQ_BIT];
  assign sbd_rx_pay = sbd_rx_frame[CD_SB_PAY_LSB+:CD_SB_PAY_W];
  assign sbd_rx_good = sbd_rx_valid & (sbd_rx_crc == sbd_rx_frame[7:0]);
  assign sbd_rx_crc_err = sbd_rx_valid & (sbd_rx_crc != sbd_rx_frame[7:0]);
  assign sbd_rx_is_ack = sbd_rx_good & (sbd_rx_op == CD_SB_ACK);
  assign sbd_rx_is_reset = sbd_rx_good & (sbd_rx_op == CD_SB_RESET);
  assign sbd_rx_is_data = sbd_rx_good & sbd_up_q & ~sbd_rx_is_ack & ~sbd_rx_is_reset;

  // Routing by opcode
  assign sbd_rx_to_trn = (sbd_rx_op >= CD_SB_TRAIN_REQ) & (sbd_rx_op <= CD_SB_LINK_DOWN);
  assign sbd_rx_to_pwr = (sbd_rx_op >= CD_SB_PWR_REQ) & (sbd_rx_op <= CD_SB_WAKE);
  assign sbd_rx_to_reg = (sbd_rx_op >= CD_SB_REG_RD) & (sbd_rx_op <= CD_SB_REG_RESP);

  // Link domain held for OFF, from the hold until the reset has left the
  // link domain
  assign sbd_lnk_off = pwr_lnk_hold | sbd_lnk_off_q;

  // A training frame for a link domain held for OFF gets no ACK, because the
  // partner reads the ACK as its request taken. Its retry reaches the link
  // domain once it runs. LINK_DOWN is still acknowledged and dropped.
  assign sbd_rx_off_wait = sbd_lnk_off & (sbd_rx_op != CD_SB_LINK_DOWN);

  // Messages for a link domain in reset are acknowledged and dropped, and so
  // are those the partner sent before it had our LINK_DOWN
  assign sbd_rx_room = sbd_rx_to_trn ? ~sbd_rx_off_wait &
                                       (lnk_in_reset | sbd_down_wait |
                                        (sbd_trn_out_room & ~sbd_trn_down_pending &
                                         ~sbd_trn_taken_q)) :
                       sbd_rx_to_pwr ? sbd_pwr_room :
                       sbd_rx_to_reg ? sbd_reg_room : 1'b1;
  assign sbd_rx_new = sbd_rx_is_data & (sbd_rx_seq == sbd_rx_exp) & sbd_rx_room;
  assign sbd_rx_dup = sbd_rx_is_data & (sbd_rx_seq != sbd_rx_exp);
  assign sbd_rx_dropped = sbd_rx_to_trn & (sbd_rx_op != CD_SB_LINK_DOWN) &
      (lnk_in_reset | sbd_down_wait);
  // A void frame took over the bit of a training frame that was on the wire,
  // so the ACK of either ends it. Waiting for the void's own ACK would hold
  // every later frame behind an exchange after each training.
  assign sbd_rx_ack_match = sbd_rx_is_ack & sbd_out_valid & (sbd_rx_seq == sbd_tx_seq) &
      ((sbd_rx_pay[OP_W-1:0] == sbd_out_op) | (sbd_out_op == OP_VOID));

  assign sbd_pwr_push = sbd_rx_new & sbd_rx_to_pwr;
  assign sbd_reg_push = sbd_rx_new & sbd_rx_to_reg;
  assign sbd_trn_out_push = ~lnk_in_reset & (sbd_trn_taken_q | sbd_trn_down_pending |
      (sbd_rx_new & sbd_rx_to_trn & ~sbd_down_wait));
  assign sbd_trn_out_msg = sbd_trn_taken_q ? {CD_SB_REQ_TAKEN, sbd_trn_taken_pay} :
      sbd_trn_down_pending ? {CD_SB_LINK_DOWN, {CD_SB_PAY_W{1'b0}}} : {sbd_rx_op, sbd_rx_pay};

  // ACK of our TRAIN_REQ, with its payload so that cd_trn can match the epoch.
  // Later frames for cd_trn wait behind the notice.
  assign sbd_trn_taken = sbd_rx_ack_match & sbd_out_trn & (sbd_out_op == CD_SB_TRAIN_REQ);

  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      sbd_trn_taken_q   <= 1'b0;
      sbd_trn_taken_pay <= {CD_SB_PAY_W{1'b0}};
    end else begin
      if (sbd_trn_taken & ~lnk_in_reset) begin
        sbd_trn_taken_q   <= 1'b1;
        sbd_trn_taken_pay <= sbd_out_pay;
      end else if (lnk_in_reset | sbd_trn_out_room) begin
        sbd_trn_taken_q <= 1'b0;
      end
    end
  end

  // Step ends from cd_trn. TRAIN_DONE is never sent, and LINK_DOWN goes as
  // our own notice. Payload bit 0 says the step ended on a link-down notice.
  assign sbd_trn_in_mark = sbd_trn_in_valid &
      ((sbd_trn_in_msg[MSG_W-1-:OP_W] == CD_SB_TRAIN_DONE) |
       (sbd_trn_in_msg[MSG_W-1-:OP_W] == CD_SB_LINK_DOWN));
  assign sbd_trn_in_take = sbd_trn_in_mark | (sbd_trn_in_valid & sbd_trn_q_room);
  assign sbd_trn_q_push = sbd_trn_in_valid & ~sbd_trn_in_mark & sbd_trn_q_room;

  // A queued frame is stale when a step end followed it, and so is every frame
  // while cd_trn has yet to answer a link-down notice
  assign sbd_trn_q_stale = (sbd_trn_stale_q != {TRN_CNT_W{1'b0}}) |
      (sbd_trn_loss_q != {TRN_CNT_W{1'b0}}) | sbd_trn_down_pending;
  assign sbd_trn_q_ready = sbd_trn_q_valid & ~sbd_trn_q_stale;
  assign sbd_trn_q_take = sbd_trn_q_valid & (sbd_trn_q_stale | sbd_load_trn);

  // Next outstanding frame: LINK_DOWN, then cd_trn, cd_pwr and cd_reg
  assign sbd_load = ~sbd_out_valid & sbd_up_q;
  assign sbd_load_link_down = sbd_load & sbd_link_down_pending;
  assign sbd_load_trn = sbd_load & ~sbd_link_down_pending & sbd_trn_q_ready;
  assign sbd_load_pwr = sbd_load & ~sbd_link_down_pending & ~sbd_trn_q_ready & pwr_sbd_valid;
  assign sbd_load_reg = sbd_load & ~sbd_link_down_pending & ~sbd_trn_q_ready & ~pwr_sbd_valid &
      reg_sbd_valid;
  assign sbd_load_msg = sbd_load_link_down ? {CD_SB_LINK_DOWN, {CD_SB_PAY_W{1'b0}}} :
                        sbd_load_trn ? sbd_trn_q_msg :
                        sbd_load_pwr ? pwr_sbd_msg : reg_sbd_msg;

  // The outstanding training frame ends with its step. One that was never on
  // the wire is simply dropped. One that was may or may not have been taken,
  // so its sequence bit stays in use: it becomes a frame of opcode zero, which
  // the partner acknowledges and drops either way. After our own link reset
  // the pending LINK_DOWN follows it as the next new frame, so the partner
  // takes exactly one LINK_DOWN.
  assign sbd_lnk_reset_rise = lnk_in_reset & ~sbd_lnk_reset_prev;
  assign sbd_trn_notice = sbd_trn_out_push & sbd_trn_out_room &
      (sbd_trn_out_msg[MSG_W-1-:OP_W] == CD_SB_LINK_DOWN);
  // A repeated LINK_DOWN means the partner missed our ACK of it and dropped the
  // training frame we sent since, so that frame is replaced as well. Its ACK
  // must not reach cd_trn as a request taken.
  assign sbd_trn_refused = sbd_rx_dup & (sbd_rx_op == CD_SB_LINK_DOWN) & sbd_trn_sent;
  assign sbd_trn_drop = sbd_lnk_reset_rise | sbd_trn_notice | sbd_trn_in_mark | sbd_trn_refused;
  assign sbd_trn_held = (sbd_out_valid & sbd_out_trn & ~sbd_rx_ack_match) | sbd_load_trn;
  assign sbd_trn_sent = ~sbd_load_trn & (sbd_out_sent | (sbd_tx_fire & sbd_send_data));
  assign sbd_pwr_ready = sbd_load_pwr;
  assign sbd_reg_ready = sbd_load_reg;

  assign sbd_retry_due = sbd_out_valid & ~sbd_out_send &
      (sbd_retry_timer == RETRY_CYCLES[RETRY_W-1:0]);

  // Outstanding frame, sequence bits and retry
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      sbd_up_q        <= 1'b0;
      sbd_tx_seq      <= 1'b0;
      sbd_rx_exp      <= 1'b0;
      sbd_out_valid   <= 1'b1;
      sbd_out_send    <= 1'b1;
      sbd_out_pwr     <= 1'b0;
      sbd_out_trn     <= 1'b0;
      sbd_out_sent    <= 1'b0;
      sbd_out_op      <= CD_SB_RESET;
      sbd_out_pay     <= {CD_SB_PAY_W{1'b0}};
      sbd_retry_timer <= {RETRY_W{1'b0}};
    end else begin
      if (sbd_load_link_down | sbd_load_trn | sbd_load_pwr | sbd_load_reg) begin
        sbd_out_valid <= 1'b1;
        sbd_out_send  <= 1'b1;
        sbd_out_pwr   <= sbd_load_pwr;
        sbd_out_trn   <= sbd_load_trn;
        sbd_out_sent  <= 1'b0;
        sbd_out_op    <= sbd_load_msg[MSG_W-1-:OP_W];
        sbd_out_pay   <= sbd_load_msg[CD_SB_PAY_W-1:0];
      end

      if (sbd_tx_fire & sbd_send_data) begin
        sbd_out_send    <= 1'b0;
        sbd_out_sent    <= 1'b1;
        sbd_retry_timer <= {RETRY_W{1'b0}};
      end else if (sbd_retry_due) begin
        sbd_out_send <= 1'b1;
      end else if (sbd_out_valid & ~sbd_out_send) begin
        sbd_retry_timer <= sbd_retry_timer + 1'b1;
      end

      if (sbd_rx_ack_match) begin
        sbd_out_valid <= 1'b0;
        if (sbd_out_op == CD_SB_RESET) begin
          sbd_up_q <= 1'b1;
        end else begin
          sbd_tx_seq <= ~sbd_tx_seq;
        end
      end

      if (sbd_rx_new) begin
        sbd_rx_exp <= ~sbd_rx_exp;
      end

      // Training frame of an ended step
      if (sbd_trn_drop & sbd_trn_held) begin
        if (sbd_trn_sent) begin
          sbd_out_trn  <= 1'b0;
          sbd_out_send <= 1'b1;
          sbd_out_op   <= OP_VOID;
          sbd_out_pay  <= {CD_SB_PAY_W{1'b0}};
        end else begin
          sbd_out_valid <= 1'b0;
        end
      end

      // The partner restarted, so both sequence bits restart and an
      // outstanding frame goes again under the new numbering. Its receiver
      // is fresh, so a training frame goes without a replacement.
      if (sbd_rx_is_reset) begin
        sbd_rx_exp <= 1'b0;
        if (sbd_up_q) begin
          sbd_tx_seq <= 1'b0;
          if (sbd_out_valid) begin
            sbd_out_send <= 1'b1;
          end
        end
        if (sbd_reg_resp_owed | sbd_trn_held) begin
          sbd_out_valid <= 1'b0;
        end
      end
    end
  end

  // ACK owed to the partner
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      sbd_ack_pending <= 1'b0;
      sbd_ack_seq     <= 1'b0;
      sbd_ack_op      <= {OP_W{1'b0}};
      sbd_ack_hold    <= 1'b0;
    end else begin
      if (sbd_tx_fire & sbd_send_ack) begin
        sbd_ack_pending <= 1'b0;
      end
      if (sbd_rx_is_reset | sbd_rx_new | sbd_rx_dup) begin
        sbd_ack_pending <= 1'b1;
        sbd_ack_seq     <= sbd_rx_seq;
        sbd_ack_op      <= sbd_rx_op;
        sbd_ack_hold    <= ~sbd_rx_is_reset & sbd_rx_dropped;
      end
    end
  end

  // A register request still held here is sent again after the partner's
  // RESET, so cd_reg is told of the RESET only when none is held.
  assign sbd_reg_req_held = (sbd_out_valid & ((sbd_out_op == CD_SB_REG_RD) |
      (sbd_out_op == CD_SB_REG_WR))) | (sbd_load_reg & ((reg_sbd_msg[MSG_W-1-:OP_W] ==
      CD_SB_REG_RD) | (reg_sbd_msg[MSG_W-1-:OP_W] == CD_SB_REG_WR)));

  // The partner's RESET voids its register requests still queued here and our
  // answers to them. cd_reg drops the ones it holds on sbd_reg_flush, so an
  // answer it hands over in that same cycle is dropped here as well.
  assign sbd_reg_resp_owed = sbd_out_valid ? (sbd_out_op == CD_SB_REG_RESP) :
      ((sbd_load_link_down | sbd_load_trn | sbd_load_pwr | sbd_load_reg) &
       (sbd_load_msg[MSG_W-1-:OP_W] == CD_SB_REG_RESP));

  assign sbd_reg_head_stale = (sbd_reg_stale_q != {CLIENT_CNT_W{1'b0}}) &
      ((sbd_reg_msg[MSG_W-1-:OP_W] == CD_SB_REG_RD) | (sbd_reg_msg[MSG_W-1-:OP_W] == CD_SB_REG_WR));
  assign sbd_reg_valid = sbd_reg_head_valid & ~sbd_reg_head_stale;
  assign sbd_reg_head_take = sbd_reg_head_valid & (reg_sbd_ready | sbd_reg_head_stale);

  // Queue entries older than the last RESET
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      sbd_reg_stale_q <= {CLIENT_CNT_W{1'b0}};
    end else if (sbd_rx_is_reset) begin
      sbd_reg_stale_q <= sbd_reg_count - {{(CLIENT_CNT_W - 1) {1'b0}}, sbd_reg_head_take};
    end else if (sbd_reg_head_take && (sbd_reg_stale_q != {CLIENT_CNT_W{1'b0}})) begin
      sbd_reg_stale_q <= sbd_reg_stale_q - 1'b1;
    end
  end

  // Queued training frames older than the last step end, and link-down
  // notices that cd_trn has not yet answered with a step end
  always @(posedge aclk or negedge sbd_lnk_rst_n) begin
    if (!sbd_lnk_rst_n) begin
      sbd_trn_stale_q <= {TRN_CNT_W{1'b0}};
      sbd_trn_loss_q  <= {TRN_CNT_W{1'b0}};
    end else begin
      if (sbd_trn_in_mark) begin
        sbd_trn_stale_q <= sbd_trn_q_count - {{(TRN_CNT_W - 1) {1'b0}}, sbd_trn_q_take};
      end else if (sbd_trn_q_take && (sbd_trn_stale_q != {TRN_CNT_W{1'b0}})) begin
        sbd_trn_stale_q <= sbd_trn_stale_q - 1'b1;
      end
      sbd_trn_loss_q <= sbd_trn_loss_q + {{(TRN_CNT_W - 1) {1'b0}}, sbd_trn_notice} -
          {{(TRN_CNT_W - 1) {1'b0}}, sbd_trn_in_mark & sbd_trn_in_msg[0]};
    end
  end

  // Link-down notices
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      sbd_lnk_reset_prev    <= 1'b1;
      sbd_lnk_off_q         <= 1'b0;
      sbd_link_down_pending <= 1'b0;
      sbd_down_wait         <= 1'b0;
      sbd_down_unsent       <= 1'b0;
      sbd_trn_down_pending  <= 1'b0;
      sbd_err_q             <= 1'b0;
      sbd_lost_q            <= 2'b00;
      sbd_reg_lost_q        <= 1'b0;
    end else begin
      sbd_lnk_reset_prev <= lnk_in_reset;
      sbd_err_q          <= sbd_rx_crc_err | sbd_rx_abort | sbd_retry_due;
      sbd_lost_q         <= {sbd_rx_is_reset, sbd_rx_new & (sbd_rx_op == CD_SB_LINK_DOWN)};
      sbd_reg_lost_q     <= sbd_rx_is_reset & ~sbd_reg_req_held;

      if (pwr_lnk_hold) begin
        sbd_lnk_off_q <= 1'b1;
      end else if (~lnk_in_reset) begin
        sbd_lnk_off_q <= 1'b0;
      end

      // OFF holds the link domain in reset on purpose, and a LINK_DOWN then
      // would reach the partner's next training as a stale link loss
      if (sbd_lnk_reset_rise & ~pwr_lnk_hold) begin
        sbd_link_down_pending <= 1'b1;
      end else if (sbd_trn_in_mark &
                   (sbd_trn_in_msg[MSG_W-1-:OP_W] == CD_SB_LINK_DOWN)) begin
        sbd_link_down_pending <= 1'b1;
      end else if (sbd_load_link_down) begin
        sbd_link_down_pending <= 1'b0;
      end

      // After our link reset, frames for cd_trn are stale until the partner
      // has our LINK_DOWN
      if (sbd_lnk_reset_rise & ~pwr_lnk_hold) begin
        sbd_down_wait <= 1'b1;
      end else if (sbd_rx_ack_match & (sbd_out_op == CD_SB_LINK_DOWN) & ~sbd_link_down_pending) begin
        sbd_down_wait <= 1'b0;
      end

      if (sbd_lnk_reset_rise & ~pwr_lnk_hold) begin
        sbd_down_unsent <= 1'b1;
      end else if (sbd_tx_fire & sbd_send_data & (sbd_out_op == CD_SB_LINK_DOWN)) begin
        sbd_down_unsent <= 1'b0;
      end

      if (lnk_in_reset) begin
        sbd_trn_down_pending <= 1'b0;
      end else if (sbd_rx_is_reset) begin
        sbd_trn_down_pending <= 1'b1;
      end else if (sbd_trn_out_room & ~sbd_trn_taken_q) begin
        sbd_trn_down_pending <= 1'b0;
      end
    end
  end

endmodule
