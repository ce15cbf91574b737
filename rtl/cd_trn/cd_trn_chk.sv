// Assertions and cover points for cd_trn

module cd_trn_chk (
    input logic        lclk,
    input logic        lrst_n,
    input logic [ 2:0] trn_lan_tx_mode,
    input logic [79:0] trn_lan_tx_map,
    input logic [ 1:0] trn_lan_tx_width,
    input logic        trn_sbd_valid,
    input logic [53:0] trn_sbd_msg,
    input logic        sbd_trn_ready,
    input logic [17:0] trn_pwr_lane_en,
    input logic        trn_link_up,
    input logic        trn_link_init,
    input logic [ 2:0] trn_reg_lstate,
    input logic        trn_reg_retrain,
    input logic        q_push,
    input logic [53:0] q_msg,
    input logic        q_room,
    input logic [ 1:0] trn_lan_rx_width,
    input logic [ 1:0] map_tx_width,
    input logic        trn_pwr_narrow,
    input logic        trn_pck_wlm_valid,
    input logic        pck_trn_wlm_ready,
    input logic        rtx_trn_wlm_done,
    input logic        trn_fec_on,
    input logic        sbd_trn_valid,
    input logic [53:0] sbd_trn_msg,
    input logic        trn_train_write,
    input logic        trn_down_evt,
    input logic [ 3:0] trn_state,
    input logic        trn_keep,
    input logic [ 7:0] trn_epoch,
    input logic [14:0] trn_timer,
    input logic        trn_llr
);

  localparam logic [2:0] M_DATA = 3'd4;

  // Sideband handshake and the outgoing queue
  a_sbd_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    trn_sbd_valid && !sbd_trn_ready |=> trn_sbd_valid && $stable(
      trn_sbd_msg
  ));

  a_queue_room :
  assert property (@(posedge lclk) disable iff (!lrst_n) q_push |-> q_room);

  // Link state
  a_up_data :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_link_up |-> trn_lan_tx_mode == M_DATA);

  a_up_lstate :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_link_up == (trn_reg_lstate == 3'd3));

  a_lstate_code :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_reg_lstate <= 3'd5);

  a_init_down :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_link_init |-> !trn_link_up);

  a_init_pulse :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_link_init |=> !trn_link_init);

  // Lane power: none in DOWN, all 18 while training, and on a link that is
  // not narrowed exactly the lanes of the map under the trained width
  logic [17:0] map_lanes;
  always_comb begin
    map_lanes = '0;
    for (int l = 0; l < 16; l++) begin
      if (l < (16 >> trn_lan_tx_width) && trn_lan_tx_map[5*l+:5] < 5'd18)
        map_lanes[trn_lan_tx_map[5*l+:5]] = 1'b1;
    end
  end

  a_down_lanes :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_reg_lstate == 3'd0 |-> trn_pwr_lane_en == 18'h0);

  a_train_lanes :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    trn_reg_lstate inside {3'd1, 3'd2, 3'd4} |-> trn_pwr_lane_en == 18'h3FFFF);

  a_up_lanes :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_link_up && !trn_pwr_narrow |-> trn_pwr_lane_en == map_lanes);

  // The transmit map uses distinct lanes in increasing order
  generate
    for (genvar l = 1; l < 16; l++) begin : g_map
      a_map_order :
      assert property (@(posedge lclk) disable iff (!lrst_n)
        trn_link_up && (l < (16 >> trn_lan_tx_width)) |->
          trn_lan_tx_map[5*l+:5] > trn_lan_tx_map[5*(l-1)+:5] && trn_lan_tx_map[5*l+:5] < 5'd18);
    end
  endgenerate

  // Cover points
  c_up :
  cover property (@(posedge lclk) $rose(trn_link_up));
  c_init :
  cover property (@(posedge lclk) trn_link_init);
  c_retrain :
  cover property (@(posedge lclk) trn_reg_retrain);
  c_x8 :
  cover property (@(posedge lclk) trn_link_up && trn_lan_tx_width == 2'd1);
  c_x4 :
  cover property (@(posedge lclk) trn_link_up && trn_lan_tx_width == 2'd2);
  c_spare :
  cover property (@(posedge lclk) trn_link_up && trn_lan_tx_map[75+:5] >= 5'd16);

  // Width change: the LM is asked for only on a live link, the transmit
  // width is never wider than trained, and a narrowed link reports it
  a_wlm_link_up :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_pck_wlm_valid |-> trn_link_up);
  a_tx_width_trained :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_lan_tx_width >= map_tx_width);
  a_narrow_flag :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    trn_link_up && trn_lan_tx_width != map_tx_width |-> trn_pwr_narrow);
  a_lanes_after_done :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_link_up && $past(
      trn_link_up
  ) && (($past(
      trn_pwr_lane_en
  ) & ~trn_pwr_lane_en) != 18'b0) |-> $past(
      rtx_trn_wlm_done
  ));
  c_wlm_taken :
  cover property (@(posedge lclk) trn_pck_wlm_valid && pck_trn_wlm_ready);
  c_wlm_done :
  cover property (@(posedge lclk) trn_link_up && rtx_trn_wlm_done && trn_pwr_narrow);
  c_rx_narrow :
  cover property (@(posedge lclk) trn_link_up && $changed(trn_lan_rx_width));

  // FEC mode: set with a link-layer initialisation, never in data mode
  a_fec_init :
  assert property (@(posedge lclk) disable iff (!lrst_n) $changed(trn_fec_on) |-> trn_link_init);
  a_fec_quiet :
  assert property (@(posedge lclk) disable iff (!lrst_n) $changed(
      trn_fec_on
  ) |-> trn_lan_tx_mode != M_DATA && $past(
      trn_lan_tx_mode
  ) != M_DATA);
  c_fec_up :
  cover property (@(posedge lclk) trn_link_up && trn_fec_on);
  c_fec_off :
  cover property (@(posedge lclk) $fell(trn_fec_on));

  // Kept TRAIN. The notice of the partner's ACK carries our request's payload.
  localparam logic [3:0] ST_DOWN = 4'd0;
  localparam logic [3:0] ST_PLL = 4'd1;
  localparam logic [3:0] ST_REQ = 4'd2;
  localparam logic [3:0] ST_ALIGN = 4'd3;
  localparam logic [3:0] ST_ACTIVE = 4'd10;
  localparam logic [3:0] ST_SLEEP = 4'd11;

  logic       rx_notice;
  logic       rx_loss;
  logic [7:0] rx_epoch;
  logic       training;
  logic       req_answered;
  logic [3:0] state_q;

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) state_q <= ST_DOWN;
    else state_q <= trn_state;
  end

  assign rx_notice = sbd_trn_valid && sbd_trn_msg[53:48] == 6'h3F;
  assign rx_loss = sbd_trn_valid && (sbd_trn_msg[53:48] == 6'h07 || sbd_trn_msg[53:48] == 6'h01);
  assign rx_epoch = sbd_trn_msg[15:8];
  assign training = !(trn_state inside {ST_DOWN, ST_ACTIVE, ST_SLEEP});
  assign req_answered = trn_state == ST_ALIGN && state_q == ST_REQ;

  // The keep flag falls only on a notice of the current epoch while training,
  // on the partner's request completing REQ, on reaching ACTIVE, or when
  // DISABLE or a fatal error takes the die DOWN
  a_keep_fall :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    $fell(trn_keep) |->
      $past(rx_notice && rx_epoch == trn_epoch && training) || req_answered || trn_link_up ||
      ($past(trn_down_evt) && trn_state == ST_DOWN));

  a_keep_write :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    trn_train_write && !trn_down_evt |=> trn_keep || req_answered || trn_link_up);

  a_keep_notice :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    rx_notice && rx_epoch == trn_epoch && training && !trn_train_write |=> !trn_keep);

  a_keep_req :
  assert property (@(posedge lclk) disable iff (!lrst_n) req_answered |-> !trn_keep);

  a_keep_active :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_link_up |-> !trn_keep);

  // A loss from the partner while kept, or with TRAIN written in the same
  // cycle, restarts training at PLL as a link-layer reset and not as a retrain.
  // Every other loss goes DOWN.
  a_loss_kept :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    rx_loss && (trn_keep || trn_train_write) && !trn_down_evt |=>
      trn_reg_lstate == 3'd1 && trn_keep && trn_llr);

  a_loss_down :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    (rx_loss || trn_down_evt) && !((trn_keep || trn_train_write) && !trn_down_evt) |=>
      trn_state == ST_DOWN && !trn_keep);

  // The restart keeps the epoch of a training under way, so the request sent
  // again is no newer than the one the partner may have adopted. From DOWN,
  // ACTIVE or SLEEP it takes the next epoch, as TRAIN there would.
  a_loss_epoch :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    rx_loss && (trn_keep || trn_train_write) && !trn_down_evt |=>
      trn_epoch == $past(trn_epoch) + ($past(training) ? 8'd0 : 8'd1));

  // Our TRAIN_REQ of the step, if any, carries the epoch that REQ leaves with,
  // so a partner waiting in REQ for our request of that epoch gets it
  logic       step_req_sent;
  logic [7:0] step_req_epoch;

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      step_req_sent <= 1'b0;
    end else if (q_push && q_msg[53:48] inside {6'h06, 6'h07}) begin
      step_req_sent <= 1'b0;
    end else if (q_push && q_msg[53:48] == 6'h03) begin
      step_req_sent  <= 1'b1;
      step_req_epoch <= q_msg[15:8];
    end
  end

  a_req_epoch :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    req_answered |-> step_req_sent && step_req_epoch == trn_epoch);

  // Every start of an attempt at PLL gets the whole training time-out
  a_timer_start :
  assert property (@(posedge lclk) disable iff (!lrst_n)
    trn_state == ST_PLL && state_q != ST_PLL |-> trn_timer == '0);

  c_keep_notice :
  cover property (@(posedge lclk) disable iff (!lrst_n) $fell(trn_keep) && $past(rx_notice));
  c_loss_kept :
  cover property (@(posedge lclk) disable iff (!lrst_n) rx_loss && trn_keep && training);
  c_loss_taken :
  cover property (@(posedge lclk) disable iff (!lrst_n) rx_loss && !trn_keep && training);
  c_loss_sleep :
  cover property (@(posedge lclk) disable iff (!lrst_n) rx_loss && trn_keep && trn_state == ST_SLEEP);
  c_req_adopt :
  cover property (@(posedge lclk) disable iff (!lrst_n) trn_state == ST_PLL && state_q == ST_REQ);

endmodule

bind cd_trn cd_trn_chk u_chk (
    .lclk             (lclk),
    .lrst_n           (lrst_n),
    .trn_lan_tx_mode  (trn_lan_tx_mode),
    .trn_lan_tx_map   (trn_lan_tx_map),
    .trn_lan_tx_width (trn_lan_tx_width),
    .trn_sbd_valid    (trn_sbd_valid),
    .trn_sbd_msg      (trn_sbd_msg),
    .sbd_trn_ready    (sbd_trn_ready),
    .trn_pwr_lane_en  (trn_pwr_lane_en),
    .trn_link_up      (trn_link_up),
    .trn_link_init    (trn_link_init),
    .trn_reg_lstate   (trn_reg_lstate),
    .trn_reg_retrain  (trn_reg_retrain),
    .q_push           (q_push),
    .q_msg            (q_msg),
    .q_room           (q_room),
    .trn_lan_rx_width (trn_lan_rx_width),
    .map_tx_width     (map_tx_width),
    .trn_pwr_narrow   (trn_pwr_narrow),
    .trn_pck_wlm_valid(trn_pck_wlm_valid),
    .pck_trn_wlm_ready(pck_trn_wlm_ready),
    .rtx_trn_wlm_done (rtx_trn_wlm_done),
    .trn_fec_on       (trn_fec_on),
    .sbd_trn_valid    (sbd_trn_valid),
    .sbd_trn_msg      (sbd_trn_msg),
    .trn_train_write  (trn_train_write),
    .trn_down_evt     (trn_down_evt),
    .trn_state        (trn_state),
    .trn_keep         (trn_keep),
    .trn_epoch        (trn_epoch),
    .trn_timer        (trn_timer),
    .trn_llr          (trn_llr)
);
