// Formal harness for the sideband frame sequence of cd_sbd

`include "cd_fv_defs.svh"

module cd_sbd_fv (
    input logic        aclk,
    input logic        arst_n,
    input logic        lnk_in_reset,
    input logic        pwr_lnk_hold,
    input logic        sb_rx_clk,
    input logic        sb_rx_data,
    input logic        trn_sbd_ready,
    input logic        trn_sbd_valid,
    input logic [53:0] trn_sbd_msg,
    input logic        pwr_sbd_ready,
    input logic        pwr_sbd_valid,
    input logic [53:0] pwr_sbd_msg,
    input logic        reg_sbd_ready,
    input logic        reg_sbd_valid,
    input logic [53:0] reg_sbd_msg
);

  `include "cd_msg_defs.vh"

  localparam int MSG_W = CD_SB_MSG_W;

  cd_sbd #(
      .MSG_W(MSG_W)
  ) u_dut (
      .aclk             (aclk),
      .arst_n           (arst_n),
      .lclk             (aclk),
      .lrst_n           (arst_n),
      .lnk_in_reset     (lnk_in_reset),
      .pwr_lnk_hold     (pwr_lnk_hold),
      .sb_tx_clk        (),
      .sb_tx_data       (),
      .sb_rx_clk        (sb_rx_clk),
      .sb_rx_data       (sb_rx_data),
      .sbd_trn_valid    (),
      .sbd_trn_msg      (),
      .trn_sbd_ready    (trn_sbd_ready),
      .trn_sbd_valid    (trn_sbd_valid),
      .trn_sbd_msg      (trn_sbd_msg),
      .sbd_trn_ready    (),
      .sbd_pwr_valid    (),
      .sbd_pwr_msg      (),
      .pwr_sbd_ready    (pwr_sbd_ready),
      .pwr_sbd_valid    (pwr_sbd_valid),
      .pwr_sbd_msg      (pwr_sbd_msg),
      .sbd_pwr_ready    (),
      .sbd_reg_valid    (),
      .sbd_reg_msg      (),
      .reg_sbd_ready    (reg_sbd_ready),
      .reg_sbd_valid    (reg_sbd_valid),
      .reg_sbd_msg      (reg_sbd_msg),
      .sbd_reg_ready    (),
      .sbd_pwr_busy     (),
      .sbd_pwr_req_start(),
      .sbd_pwr_lost     (),
      .sbd_up           (),
      .sbd_reg_err      (),
      .sbd_reg_lost     (),
      .sbd_reg_flush    ()
  );

  // Frames handed to the serializer, and frames decoded by the receiver.
  // The proof cuts both wire ends, so any frame can arrive in any cycle and
  // the serializer takes a frame whenever it likes.
  logic                   tx_fire;
  logic [           63:0] tx_frame;
  logic [            5:0] tx_op;
  logic                   tx_seq;
  logic [CD_SB_PAY_W-1:0] tx_pay;
  logic                   tx_data;
  logic                   tx_reset;
  logic                   rx_ack;
  logic                   rx_reset;
  logic                   rx_seq;
  logic [            5:0] rx_ack_op;

  assign tx_fire   = u_dut.sbd_tx_fire;
  assign tx_frame  = u_dut.sbd_tx_frame;
  assign tx_op     = tx_frame[CD_SB_OP_LSB+:6];
  assign tx_seq    = tx_frame[CD_SB_SEQ_BIT];
  assign tx_pay    = tx_frame[CD_SB_PAY_LSB+:CD_SB_PAY_W];
  assign tx_data   = tx_fire && !u_dut.sbd_send_ack;
  assign tx_reset  = tx_data && (tx_op == CD_SB_RESET);
  assign rx_ack    = u_dut.sbd_rx_is_ack;
  assign rx_reset  = u_dut.sbd_rx_is_reset;
  assign rx_seq    = u_dut.sbd_rx_seq;
  assign rx_ack_op = u_dut.sbd_rx_pay[5:0];

  // Frames taken from the clients (and the LINK_DOWN notice) for sending
  logic             take;
  logic [MSG_W-1:0] take_msg;

  assign take = u_dut.sbd_load_link_down || u_dut.sbd_load_trn || u_dut.sbd_load_pwr ||
      u_dut.sbd_load_reg;
  assign take_msg = u_dut.sbd_load_msg;

  // Reference: our RESET acknowledged, the outstanding frame, the bit it
  // carries and the bit of the next new frame
  logic                   up;
  logic                   outstanding;
  logic [            5:0] out_op;
  logic [CD_SB_PAY_W-1:0] out_pay;
  logic                   out_seq;
  logic                   next_seq;
  logic                   sent;
  logic                   last_seq;
  logic                   reset_since;
  logic                   ack_match;
  logic                   resp_owed;
  logic                   out_trn;
  logic                   trn_fresh;
  logic                   trn_held;
  logic                   trn_drop;
  logic                   reset_rise;

  // Step ends that the unit acts on: its own link reset, a link-down notice
  // for cd_trn and a step end from cd_trn
  assign trn_drop   = u_dut.sbd_trn_drop;
  assign reset_rise = u_dut.sbd_lnk_reset_rise;
  assign trn_held   = take ? u_dut.sbd_load_trn : (outstanding && out_trn && !ack_match);

  assign ack_match = rx_ack && up && outstanding && (rx_seq == out_seq) &&
      (rx_ack_op == out_op || out_op == 6'h00);
  assign resp_owed = (outstanding && out_op == CD_SB_REG_RESP) ||
      (take && take_msg[MSG_W-1-:6] == CD_SB_REG_RESP);

  always_ff @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      up          <= 1'b0;
      outstanding <= 1'b0;
      out_op      <= '0;
      out_pay     <= '0;
      out_seq     <= 1'b0;
      next_seq    <= 1'b0;
      sent        <= 1'b0;
      last_seq    <= 1'b0;
      reset_since <= 1'b0;
      out_trn     <= 1'b0;
      trn_fresh   <= 1'b0;
    end else begin
      if (!up && rx_ack && (rx_seq == 1'b0) && (rx_ack_op == CD_SB_RESET)) begin
        up <= 1'b1;
      end

      // A new frame takes the next bit, and an acknowledged one flips it
      if (take) begin
        outstanding <= 1'b1;
        out_op      <= take_msg[MSG_W-1-:6];
        out_pay     <= take_msg[CD_SB_PAY_W-1:0];
        out_seq     <= next_seq;
        sent        <= 1'b0;
        out_trn     <= u_dut.sbd_load_trn;
        trn_fresh   <= u_dut.sbd_load_trn;
      end
      if (ack_match) begin
        outstanding <= 1'b0;
        next_seq    <= ~out_seq;
      end

      // Every transmission, first or retry
      if (up && tx_data) begin
        sent        <= 1'b1;
        last_seq    <= tx_seq;
        reset_since <= 1'b0;
      end

      // A training frame of an ended step is dropped before it is sent, and
      // after that it keeps its bit as a frame the partner only acknowledges
      if (trn_drop && trn_held) begin
        trn_fresh <= 1'b0;
        if (!take && (sent || tx_data)) begin
          out_trn <= 1'b0;
          out_op  <= 6'h00;
          out_pay <= '0;
        end else begin
          outstanding <= 1'b0;
        end
      end

      // The partner restarted: both the outstanding frame and the next
      // new one use 0, and an answer to the partner or a training frame is
      // dropped
      if (up && rx_reset) begin
        out_seq     <= 1'b0;
        next_seq    <= 1'b0;
        reset_since <= 1'b1;
        if (resp_owed || (take ? u_dut.sbd_load_trn : outstanding && out_trn)) outstanding <= 1'b0;
      end
    end
  end

  // LINK_DOWN owed since our link reset and not yet on the wire, and whether
  // the pending ACK is of a training frame dropped for that reset
  logic ld_unsent;
  logic ack_of_dropped;
  logic rx_train;

  assign rx_train = u_dut.sbd_rx_op >= CD_SB_TRAIN_REQ && u_dut.sbd_rx_op <= CD_SB_TRAIN_DONE;

  // Link domain held for OFF, until its reset has ended
  logic held_off;

  always_ff @(posedge aclk or negedge arst_n) begin
    if (!arst_n) held_off <= 1'b0;
    else if (pwr_lnk_hold) held_off <= 1'b1;
    else if (!lnk_in_reset) held_off <= 1'b0;
  end

  always_ff @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      ld_unsent      <= 1'b0;
      ack_of_dropped <= 1'b0;
    end else begin
      if (reset_rise && !pwr_lnk_hold) ld_unsent <= 1'b1;
      else if (tx_data && tx_op == CD_SB_LINK_DOWN) ld_unsent <= 1'b0;
      if (rx_reset || u_dut.sbd_rx_new || u_dut.sbd_rx_dup)
        ack_of_dropped <= !rx_reset && rx_train && (lnk_in_reset || u_dut.sbd_down_wait);
    end
  end

`ifdef FORMAL
  // Start in reset
  logic fv_started = 1'b0;
  always_ff @(posedge aclk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!arst_n);

  // Clients never hand over the RESET opcode, which only cd_sbd sends
  always_comb if (take) assume (take_msg[MSG_W-1-:6] != CD_SB_RESET);

  // Training opcodes come from cd_trn only
  always_comb
    if (u_dut.sbd_load_pwr || u_dut.sbd_load_reg)
      assume (take_msg[MSG_W-1-:6] < CD_SB_TRAIN_REQ || take_msg[MSG_W-1-:6] > CD_SB_TRAIN_DONE);
`endif

  // RESET opens the link with sequence bit 0, and nothing else goes first
  `CD_FV_ASSERT(a_reset_first, aclk, arst_n, !(tx_data && !up) || (tx_reset && !tx_seq))

  // After it every data frame is the outstanding one, with the reference bit
  `CD_FV_ASSERT(a_frame, aclk, arst_n,
                !(tx_data && up) || (outstanding && tx_op == out_op && tx_pay == out_pay))
  `CD_FV_ASSERT(a_seq, aclk, arst_n, !(tx_data && up) || tx_seq == out_seq)

  // A retry repeats the bit of the transmission before it, unless the
  // partner's RESET came in between, which restarts the bit at 0
  `CD_FV_ASSERT(a_retry_repeats, aclk, arst_n,
                !(tx_data && up && sent) || tx_seq == (reset_since ? 1'b0 : last_seq))

  // A training frame goes only while its step lasts
  `CD_FV_ASSERT(a_trn_fresh, aclk, arst_n,
                !(tx_data && up && tx_op >= CD_SB_TRAIN_REQ && tx_op <= CD_SB_TRAIN_DONE) ||
                trn_fresh)

  // The ACK of a training frame dropped after our link reset goes only once
  // our LINK_DOWN has started, because the partner reads it as its request taken
  `CD_FV_ASSERT(a_ack_after_link_down, aclk, arst_n,
                !(tx_fire && u_dut.sbd_send_ack && ack_of_dropped) || !ld_unsent)

  // A training frame for a link domain held for OFF is neither taken nor
  // acknowledged
  `CD_FV_ASSERT(a_off_not_taken, aclk, arst_n,
                !(u_dut.sbd_rx_new && rx_train) || !(pwr_lnk_hold || held_off))

  // The notice of an ACK goes only for our fresh TRAIN_REQ
  `CD_FV_ASSERT(a_taken_fresh, aclk, arst_n,
                !u_dut.sbd_trn_taken || (outstanding && out_trn && trn_fresh &&
                                         out_op == CD_SB_TRAIN_REQ))

`ifdef FORMAL
  // Induction helpers: the reference state is the unit's own frame register
  `CD_FV_ASSERT(h_ack_order, aclk, arst_n,
                ld_unsent == u_dut.sbd_down_unsent && ack_of_dropped == u_dut.sbd_ack_hold)
  `CD_FV_ASSERT(h_up, aclk, arst_n, up == u_dut.sbd_up_q)
  `CD_FV_ASSERT(h_off, aclk, arst_n, held_off == u_dut.sbd_lnk_off_q)
  `CD_FV_ASSERT(h_before_up, aclk, arst_n,
                up || (u_dut.sbd_out_valid && u_dut.sbd_out_op == CD_SB_RESET &&
                       !u_dut.sbd_out_trn && !u_dut.sbd_tx_seq && !outstanding && !next_seq))
  `CD_FV_ASSERT(h_outstanding, aclk, arst_n, !up || outstanding == u_dut.sbd_out_valid)
  `CD_FV_ASSERT(h_frame, aclk, arst_n,
                !(up && outstanding) ||
                (out_op == u_dut.sbd_out_op && out_op != CD_SB_RESET &&
                 out_pay == u_dut.sbd_out_pay && out_seq == u_dut.sbd_tx_seq &&
                 out_seq == next_seq))
  `CD_FV_ASSERT(h_trn, aclk, arst_n,
                !(up && outstanding) ||
                (out_trn == u_dut.sbd_out_trn && sent == u_dut.sbd_out_sent &&
                 (!out_trn || trn_fresh) &&
                 (out_trn || out_op < CD_SB_TRAIN_REQ || out_op > CD_SB_TRAIN_DONE)))
  `CD_FV_ASSERT(h_next, aclk, arst_n, !(up && !outstanding) || next_seq == u_dut.sbd_tx_seq)
  `CD_FV_ASSERT(h_last, aclk, arst_n,
                !(up && outstanding && sent) || (reset_since ? !out_seq : last_seq == out_seq))
`endif

  // Reachability
  `CD_FV_COVER(c_second_frame, aclk, arst_n, tx_data && up && !sent && tx_seq)
  `CD_FV_COVER(c_retry, aclk, arst_n, tx_data && up && sent)
  `CD_FV_COVER(c_restart, aclk, arst_n, tx_data && up && sent && reset_since && last_seq)
  `CD_FV_COVER(c_answer_dropped, aclk, arst_n, up && rx_reset && outstanding && out_op == CD_SB_REG_RESP)
  `CD_FV_COVER(c_trn_replaced, aclk, arst_n, tx_data && up && sent && tx_op == 6'h00)
  `CD_FV_COVER(c_trn_reset_void, aclk, arst_n, up && trn_drop && trn_held && reset_rise && sent)
  `CD_FV_COVER(c_off_refused, aclk, arst_n,
               up && u_dut.sbd_rx_is_data && rx_train && !u_dut.sbd_rx_dup && held_off)
  `CD_FV_COVER(c_ack_held, aclk, arst_n, up && tx_data && tx_op == CD_SB_LINK_DOWN &&
               u_dut.sbd_ack_pending && ack_of_dropped)
  `CD_FV_COVER(c_taken, aclk, arst_n, up && u_dut.sbd_trn_taken)
  `CD_FV_COVER(c_answer_taken_dropped, aclk, arst_n,
               up && rx_reset && take && take_msg[MSG_W-1-:6] == CD_SB_REG_RESP)

endmodule
