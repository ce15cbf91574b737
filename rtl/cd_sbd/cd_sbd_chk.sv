// Assertions for cd_sbd

module cd_sbd_chk #(
    parameter int MSG_W = 54
) (
    input logic             aclk,
    input logic             arst_n,
    input logic             lclk,
    input logic             lrst_n,
    input logic             lnk_in_reset,
    input logic             sb_tx_clk,
    input logic             sb_tx_data,
    input logic             sbd_trn_valid,
    input logic [MSG_W-1:0] sbd_trn_msg,
    input logic             trn_sbd_ready,
    input logic             trn_sbd_valid,
    input logic [MSG_W-1:0] trn_sbd_msg,
    input logic             sbd_trn_ready,
    input logic             sbd_pwr_valid,
    input logic [MSG_W-1:0] sbd_pwr_msg,
    input logic             pwr_sbd_ready,
    input logic             pwr_sbd_valid,
    input logic [MSG_W-1:0] pwr_sbd_msg,
    input logic             sbd_pwr_ready,
    input logic             sbd_reg_valid,
    input logic [MSG_W-1:0] sbd_reg_msg,
    input logic             reg_sbd_ready,
    input logic             reg_sbd_valid,
    input logic [MSG_W-1:0] reg_sbd_msg,
    input logic             sbd_reg_ready,
    input logic             sbd_up,
    input logic             sbd_pwr_push,
    input logic             sbd_pwr_room,
    input logic             sbd_reg_push,
    input logic             sbd_reg_room,
    input logic [      1:0] sbd_pwr_count,
    input logic [      1:0] sbd_reg_count,
    input logic             sbd_trn_out_push,
    input logic             sbd_trn_out_room,
    input logic             sbd_load_link_down,
    input logic             sbd_load_trn,
    input logic             sbd_load_pwr,
    input logic             sbd_load_reg,
    input logic             sbd_out_valid,
    input logic             sbd_retry_due,
    input logic             sbd_rx_dup,
    input logic             sbd_rx_is_reset,
    input logic             sbd_rx_crc_err,
    input logic             sbd_tx_fire,
    input logic             sbd_send_ack,
    input logic [     63:0] sbd_tx_frame,
    input logic             sbd_rx_is_ack,
    input logic             sbd_rx_seq,
    input logic [     47:0] sbd_rx_pay,
    input logic [MSG_W-1:0] sbd_load_msg,
    input logic             sbd_reg_lost,
    input logic             sbd_reg_head_valid,
    input logic             sbd_reg_head_stale,
    input logic             sbd_trn_drop,
    input logic             sbd_lnk_reset_rise,
    input logic             pwr_lnk_hold,
    input logic             sbd_rx_new,
    input logic [      5:0] sbd_rx_op,
    input logic             sbd_down_wait,
    input logic             sbd_trn_taken,
    input logic [MSG_W-1:0] sbd_trn_out_msg,
    input logic             sbd_rx_good
);

  localparam logic [5:0] OP_RESET = 6'h01;
  localparam logic [5:0] OP_TRAIN_REQ = 6'h03;
  localparam logic [5:0] OP_TRAIN_DONE = 6'h06;
  localparam logic [5:0] OP_REQ_TAKEN = 6'h3F;
  localparam logic [5:0] OP_LINK_DOWN = 6'h07;
  localparam logic [5:0] OP_VOID = 6'h00;
  localparam logic [5:0] OP_REG_RD = 6'h0D;
  localparam logic [5:0] OP_REG_WR = 6'h0E;
  localparam logic [5:0] OP_REG_RESP = 6'h0F;

  // Frame sequence reference: our RESET acknowledged, the outstanding frame,
  // the bit it carries and the bit of the next new frame
  logic        tx_data;
  logic [ 5:0] tx_op;
  logic        tx_seq;
  logic [47:0] tx_pay;
  logic        take;
  logic        ack_match;
  logic        up;
  logic        outstanding;
  logic [ 5:0] out_op;
  logic [47:0] out_pay;
  logic        out_seq;
  logic        next_seq;
  logic        sent;
  logic        last_seq;
  logic        reset_since;
  logic        reg_req_held;
  logic        resp_owed;
  logic        out_trn;
  logic        trn_fresh;
  logic        tx_training;

  assign tx_data = sbd_tx_fire && !sbd_send_ack;
  assign tx_op = sbd_tx_frame[63:58];
  assign tx_seq = sbd_tx_frame[57];
  assign tx_pay = sbd_tx_frame[55:8];
  assign tx_training = tx_op >= OP_TRAIN_REQ && tx_op <= OP_TRAIN_DONE;
  assign take = sbd_load_link_down || sbd_load_trn || sbd_load_pwr || sbd_load_reg;
  assign ack_match = sbd_rx_is_ack && up && outstanding && (sbd_rx_seq == out_seq) &&
      (sbd_rx_pay[5:0] == out_op || out_op == OP_VOID);
  assign reg_req_held = (outstanding && (out_op == OP_REG_RD || out_op == OP_REG_WR)) ||
      (sbd_load_reg && (sbd_load_msg[MSG_W-1-:6] == OP_REG_RD ||
                        sbd_load_msg[MSG_W-1-:6] == OP_REG_WR));
  assign resp_owed = (outstanding && out_op == OP_REG_RESP) ||
      (take && sbd_load_msg[MSG_W-1-:6] == OP_REG_RESP);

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
      if (!up && sbd_rx_is_ack && !sbd_rx_seq && sbd_rx_pay[5:0] == OP_RESET) up <= 1'b1;
      if (take) begin
        outstanding <= 1'b1;
        out_op      <= sbd_load_msg[MSG_W-1-:6];
        out_pay     <= sbd_load_msg[47:0];
        out_seq     <= next_seq;
        sent        <= 1'b0;
        out_trn     <= sbd_load_trn;
        trn_fresh   <= sbd_load_trn;
      end
      if (ack_match) begin
        outstanding <= 1'b0;
        next_seq    <= ~out_seq;
      end
      if (up && tx_data) begin
        sent        <= 1'b1;
        last_seq    <= tx_seq;
        reset_since <= 1'b0;
      end
      // A training frame ends with its step. Once on the wire it keeps its
      // sequence bit as opcode zero.
      if (sbd_trn_drop && (take ? sbd_load_trn : outstanding && out_trn && !ack_match)) begin
        trn_fresh <= 1'b0;
        if (!take && (sent || tx_data)) begin
          out_trn <= 1'b0;
          out_op  <= OP_VOID;
          out_pay <= '0;
        end else begin
          outstanding <= 1'b0;
        end
      end
      if (up && sbd_rx_is_reset) begin
        if ((take ? sbd_load_trn : outstanding && out_trn)) outstanding <= 1'b0;
        out_seq     <= 1'b0;
        next_seq    <= 1'b0;
        reset_since <= 1'b1;
        // Our answer to a request from before the partner's reset goes nowhere
        if (resp_owed) outstanding <= 1'b0;
      end
    end
  end

  // A LINK_DOWN owed since our link reset and not yet on the wire, and whether
  // the pending ACK is of a training frame dropped for that reset
  logic ld_unsent;
  logic ack_of_dropped;

  always_ff @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      ld_unsent      <= 1'b0;
      ack_of_dropped <= 1'b0;
    end else begin
      if (sbd_lnk_reset_rise && !pwr_lnk_hold) ld_unsent <= 1'b1;
      else if (tx_data && tx_op == OP_LINK_DOWN) ld_unsent <= 1'b0;
      if (sbd_rx_is_reset || sbd_rx_new || sbd_rx_dup)
        ack_of_dropped <= !sbd_rx_is_reset && sbd_rx_op >= OP_TRAIN_REQ &&
            sbd_rx_op <= OP_TRAIN_DONE && (lnk_in_reset || sbd_down_wait);
    end
  end

  // The partner takes an ACK as its request taken, so the ACK of a frame we
  // dropped goes only after our LINK_DOWN has started
  a_ack_after_link_down :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   sbd_tx_fire && sbd_send_ack && ack_of_dropped |-> !ld_unsent);
  c_ack_held :
  cover property (@(posedge aclk) disable iff (!arst_n) tx_data && ack_of_dropped && ld_unsent);

  // Link domain held for OFF, until its reset has ended
  logic held_off;
  logic rx_training;

  assign rx_training = sbd_rx_op >= OP_TRAIN_REQ && sbd_rx_op <= OP_TRAIN_DONE;

  always_ff @(posedge aclk or negedge arst_n) begin
    if (!arst_n) held_off <= 1'b0;
    else if (pwr_lnk_hold) held_off <= 1'b1;
    else if (!lnk_in_reset) held_off <= 1'b0;
  end

  // A training frame for a link domain held for OFF is not taken, and so not
  // acknowledged, because the partner reads the ACK as its request taken
  a_off_not_taken :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   sbd_rx_new && rx_training |-> !(pwr_lnk_hold || held_off));
  c_off_refused :
  cover property (@(posedge aclk) disable iff (!arst_n)
                  sbd_rx_good && sbd_up && rx_training && !sbd_rx_dup && (pwr_lnk_hold || held_off));

  // The ACK notice follows the ACK of our fresh TRAIN_REQ, and enters the
  // cd_trn queue before any later frame
  a_taken_only_req :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   sbd_trn_taken |-> outstanding && out_trn && out_op == OP_TRAIN_REQ);
  a_taken_first :
  assert property (@(posedge aclk) disable iff (!arst_n || lnk_in_reset)
                   sbd_trn_taken |=> sbd_trn_out_push && sbd_trn_out_msg[MSG_W-1-:6] == OP_REQ_TAKEN);
  c_taken :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_trn_taken);

  // Alternating bit, as proved in dv/formal/cd_sbd_fv.sv
  a_seq_reset_first :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   tx_data && !up |-> tx_op == OP_RESET && !tx_seq);
  a_seq_frame :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   tx_data && up |-> outstanding && tx_op == out_op && tx_pay == out_pay);
  a_seq_bit :
  assert property (@(posedge aclk) disable iff (!arst_n) tx_data && up |-> tx_seq == out_seq);
  a_seq_retry :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   tx_data && up && sent |-> tx_seq == (reset_since ? 1'b0 : last_seq));
  c_seq_retry :
  cover property (@(posedge aclk) disable iff (!arst_n) tx_data && up && sent && !reset_since);
  // No training frame goes after the step that formed it has ended
  a_trn_fresh :
  assert property (@(posedge aclk) disable iff (!arst_n) tx_data && up && tx_training |-> trn_fresh);
  c_trn_replaced :
  cover property (@(posedge aclk) disable iff (!arst_n) tx_data && up && sent && !out_trn &&
                  tx_op == OP_VOID);
  c_trn_dropped_unsent :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_trn_drop && outstanding && out_trn && !sent);
  c_seq_restart :
  cover property (@(posedge aclk) disable iff (!arst_n) tx_data && up && sent && reset_since);

  // cd_reg hears of the partner's RESET only when no register request of ours
  // is held, because a held one goes again
  a_reg_lost :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   sbd_rx_is_reset && !reg_req_held |=> sbd_reg_lost);
  a_reg_lost_only :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   ##1 sbd_reg_lost |-> $past(sbd_rx_is_reset && !reg_req_held));
  c_reg_lost_while_up :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_reg_lost && up);
  c_reg_request_resent :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_rx_is_reset && up && reg_req_held);
  c_reg_answer_dropped :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_rx_is_reset && up && resp_owed);
  c_reg_request_dropped :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_reg_head_valid && sbd_reg_head_stale);

  // Handshakes towards the clients: valid held and data stable until taken.
  // The partner's RESET withdraws register messages on both sides.
  a_pwr_out_hold :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   sbd_pwr_valid && !pwr_sbd_ready |=> sbd_pwr_valid && $stable(
      sbd_pwr_msg
  ));
  a_reg_out_hold :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   sbd_reg_valid && !reg_sbd_ready && !sbd_rx_is_reset |=> sbd_reg_valid && $stable(
      sbd_reg_msg
  ));
  a_trn_out_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n)
                   sbd_trn_valid && !trn_sbd_ready |=> sbd_trn_valid && $stable(
      sbd_trn_msg
  ));

  // Handshakes from the clients
  a_pwr_in_hold :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   pwr_sbd_valid && !sbd_pwr_ready |=> pwr_sbd_valid && $stable(
      pwr_sbd_msg
  ));
  a_reg_in_hold :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   reg_sbd_valid && !sbd_reg_ready && !sbd_rx_is_reset |=> reg_sbd_valid && $stable(
      reg_sbd_msg
  ));
  a_trn_in_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n)
                   trn_sbd_valid && !sbd_trn_ready |=> trn_sbd_valid && $stable(
      trn_sbd_msg
  ));

  // Delivery queues never overflow
  a_pwr_push_room :
  assert property (@(posedge aclk) disable iff (!arst_n) sbd_pwr_push |-> sbd_pwr_room);
  a_reg_push_room :
  assert property (@(posedge aclk) disable iff (!arst_n) sbd_reg_push |-> sbd_reg_room);
  a_pwr_count :
  assert property (@(posedge aclk) disable iff (!arst_n) sbd_pwr_count <= 2);
  a_reg_count :
  assert property (@(posedge aclk) disable iff (!arst_n) sbd_reg_count <= 2);
  a_trn_push_room :
  assert property (@(posedge aclk) disable iff (!arst_n || lnk_in_reset)
                   sbd_trn_out_push |-> sbd_trn_out_room);

  // One frame outstanding, taken only once the link is up
  a_load_onehot :
  assert property (@(posedge aclk) disable iff (!arst_n) $onehot0(
      {sbd_load_link_down, sbd_load_trn, sbd_load_pwr, sbd_load_reg}
  ));
  a_load_when_free :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   (sbd_load_link_down || sbd_load_trn || sbd_load_pwr || sbd_load_reg) |->
                   sbd_up && !sbd_out_valid);
  a_up_stays :
  assert property (@(posedge aclk) disable iff (!arst_n) sbd_up |=> sbd_up);
  a_no_link_msgs_in_reset :
  assert property (@(posedge aclk) disable iff (!arst_n) lnk_in_reset |-> !sbd_load_trn);

  // The clock wire is quiet outside frames and data only changes while it is low
  a_data_quiet :
  assert property (@(posedge aclk) disable iff (!arst_n) sb_tx_clk && $past(
      sb_tx_clk
  ) |-> $stable(
      sb_tx_data
  ));

  // Interesting cases
  c_retry :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_retry_due);
  c_dup :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_rx_dup);
  c_partner_reset_while_up :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_rx_is_reset && sbd_up);
  c_crc_err :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_rx_crc_err);
  c_link_down_sent :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_load_link_down);
  c_ack_sent :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_tx_fire && sbd_send_ack);
  c_pwr_full :
  cover property (@(posedge aclk) disable iff (!arst_n) !sbd_pwr_room && pwr_sbd_ready == 1'b0);

endmodule

bind cd_sbd cd_sbd_chk #(.MSG_W(MSG_W)) u_chk (.*);
