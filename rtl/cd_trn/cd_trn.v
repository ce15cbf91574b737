// Link training and link state. Both dies swap TRAIN_REQ over the sideband,
// then run ALIGN and the lane test on the lanes, swap LANE_RESULT, build the
// lane maps and finish with MARKER deskew and SYNC, again on the lanes.
// Each lane step moves on only after the local receiver has seen the partner
// in the same step, so the two dies stay in step with two sideband exchanges.

module cd_trn #(
    parameter integer LANES      = 18,
    parameter integer DATA_LANES = 16,
    parameter integer IDX_W      = 5,
    parameter integer MSG_W      = 54,
    parameter integer TIMEOUT_W  = 15
) (
    input  wire                        lclk,
    input  wire                        lrst_n,
    output wire [                 2:0] trn_lan_tx_mode,
    output wire [                 2:0] trn_lan_rx_mode,
    output wire [DATA_LANES*IDX_W-1:0] trn_lan_tx_map,
    output wire [DATA_LANES*IDX_W-1:0] trn_lan_rx_map,
    output wire [                 1:0] trn_lan_tx_width,
    output wire [                 1:0] trn_lan_tx_run_width,
    output wire [                 1:0] trn_lan_rx_width,
    input  wire [           LANES-1:0] lan_trn_align_ok,
    input  wire [     LANES*IDX_W-1:0] lan_trn_align_id,
    input  wire [           LANES-1:0] lan_trn_ltest_ok,
    input  wire                        lan_trn_ltest_done,
    input  wire                        lan_trn_deskew_ok,
    input  wire                        lan_trn_sync_ok,
    input  wire                        sbd_trn_valid,
    input  wire [           MSG_W-1:0] sbd_trn_msg,
    output wire                        trn_sbd_ready,
    output wire                        trn_sbd_valid,
    output wire [           MSG_W-1:0] trn_sbd_msg,
    input  wire                        sbd_trn_ready,
    output wire [           LANES-1:0] trn_pwr_lane_en,
    input  wire                        pwr_trn_lanes_up,
    input  wire                        pwr_trn_sleep,
    input  wire                        pwr_trn_wake,
    input  wire                        pwr_trn_hold,
    output wire                        trn_link_up,
    output wire                        trn_link_init,
    output wire                        trn_link_lost,
    input  wire                        rtx_trn_retrain,
    input  wire                        upk_trn_fatal_err,
    input  wire [                 1:0] pwr_trn_width,
    output wire                        trn_pwr_narrow,
    output wire                        trn_pck_wlm_valid,
    output wire [               127:0] trn_pck_wlm_data,
    input  wire                        pck_trn_wlm_ready,
    input  wire                        upk_trn_wlm_valid,
    input  wire [                 1:0] upk_trn_wlm_width,
    input  wire [                 7:0] upk_trn_wlm_epoch,
    input  wire                        rtx_trn_wlm_done,
    input  wire [                 1:0] cfg_width,
    input  wire                        cfg_spare_en,
    input  wire                        cfg_auto_train,
    input  wire                        cfg_train,
    input  wire                        cfg_retrain,
    input  wire                        cfg_disable,
    input  wire                        reg_trn_fec_en,
    output wire                        trn_fec_on,
    output wire [                 2:0] trn_reg_lstate,
    output wire [                 1:0] trn_reg_tx_width,
    output wire [                 1:0] trn_reg_rx_width,
    output wire [           LANES-1:0] trn_reg_good,
    output wire [DATA_LANES*IDX_W-1:0] trn_reg_rx_map,
    output wire                        trn_reg_reversed,
    output wire                        trn_reg_retrain
);

  // The shared definitions are only partly used here
  // verilator lint_off UNUSEDPARAM
  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"
  `include "cd_reg_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer STATE_W = 4;
  localparam integer EPOCH_W = 8;
  localparam integer WAIT_W = 8;
  localparam integer CNT_W = 5;
  localparam integer OP_W = 6;
  localparam integer PAY_W = MSG_W - OP_W;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_CNT_W = 3;
  localparam integer RESUME_W = 11;
  localparam [WAIT_W-1:0] ALIGN_SETTLE = 8'd64;
  localparam [WAIT_W-1:0] MARKER_HOLD = 8'd128;
  localparam [RESUME_W-1:0] RESUME_LIMIT = {RESUME_W{1'b1}};
  localparam [2:0] LANE_SETTLE = 3'd4;
  localparam [IDX_W-1:0] NO_LANE = {IDX_W{1'b1}};
  localparam [IDX_W-1:0] LAST_LANE = LANES[IDX_W-1:0] - 1'b1;
  localparam [CNT_W-1:0] X16_LANES = 5'd16;
  localparam [CNT_W-1:0] X8_LANES = 5'd8;
  localparam [CNT_W-1:0] X4_LANES = 5'd4;

  // TRAIN_REQ and LANE_RESULT payload fields
  localparam integer REQ_LLR_BIT = 0;
  localparam integer REQ_WIDTH_LSB = 1;
  localparam integer REQ_SPARE_BIT = 3;
  localparam integer REQ_RETRAIN_BIT = 4;
  localparam integer REQ_FEC_BIT = 5;
  localparam integer REQ_EPOCH_LSB = 8;
  localparam integer RES_REVERSED_BIT = 18;

  // Link states
  localparam [STATE_W-1:0] ST_DOWN = 4'd0;
  localparam [STATE_W-1:0] ST_PLL = 4'd1;
  localparam [STATE_W-1:0] ST_REQ = 4'd2;
  localparam [STATE_W-1:0] ST_ALIGN = 4'd3;
  localparam [STATE_W-1:0] ST_LTEST = 4'd4;
  localparam [STATE_W-1:0] ST_RESULT = 4'd5;
  localparam [STATE_W-1:0] ST_MAP = 4'd6;
  localparam [STATE_W-1:0] ST_WIDTH = 4'd7;
  localparam [STATE_W-1:0] ST_MARKER = 4'd8;
  localparam [STATE_W-1:0] ST_SYNC = 4'd9;
  localparam [STATE_W-1:0] ST_ACTIVE = 4'd10;
  localparam [STATE_W-1:0] ST_SLEEP = 4'd11;

  reg [STATE_W-1:0] trn_state;
  reg [TIMEOUT_W-1:0] trn_timer;
  reg [WAIT_W-1:0] trn_wait;
  reg trn_llr;
  reg trn_retraining;
  reg trn_resume;
  reg trn_keep;
  reg trn_resume_miss;
  reg [RESUME_W-1:0] trn_resume_wait;
  reg [EPOCH_W-1:0] trn_epoch;
  reg trn_init_pulse;
  reg trn_retrain_pulse;

  // Control edges
  reg trn_train_q;
  reg trn_retrain_q;
  reg trn_disable_q;
  reg trn_rtx_retrain_q;
  reg trn_wake_q;
  wire trn_train_write = cfg_train & ~trn_train_q;
  wire trn_train_evt = trn_train_write | (pwr_trn_wake & ~trn_wake_q);
  wire trn_disable_evt = cfg_disable & ~trn_disable_q;

  // A fatal protocol error at cd_upk takes the link down as DISABLE does
  wire trn_down_evt = trn_disable_evt | upk_trn_fatal_err;
  wire trn_retrain_evt = (cfg_retrain & ~trn_retrain_q) | (rtx_trn_retrain & ~trn_rtx_retrain_q);

  // A local retrain during a SLEEP or OFF handshake is held for cd_pwr, which
  // either ends the handshake first or leaves it to the wake from SLEEP
  reg trn_retrain_owed;
  wire trn_retrain_go = (trn_retrain_evt | trn_retrain_owed) & ~pwr_trn_hold;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      trn_train_q       <= 1'b0;
      trn_retrain_q     <= 1'b0;
      trn_disable_q     <= 1'b0;
      trn_rtx_retrain_q <= 1'b0;
      trn_wake_q        <= 1'b0;
    end else begin
      trn_train_q       <= cfg_train;
      trn_retrain_q     <= cfg_retrain;
      trn_disable_q     <= cfg_disable;
      trn_rtx_retrain_q <= rtx_trn_retrain;
      trn_wake_q        <= pwr_trn_wake;
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      trn_retrain_owed <= 1'b0;
    end else if ((trn_state != ST_ACTIVE) || !pwr_trn_hold) begin
      trn_retrain_owed <= 1'b0;
    end else if (trn_retrain_evt) begin
      trn_retrain_owed <= 1'b1;
    end
  end

  // Received messages
  wire [OP_W-1:0] rx_op = sbd_trn_msg[MSG_W-1-:OP_W];
  wire [PAY_W-1:0] rx_pay = sbd_trn_msg[PAY_W-1:0];
  wire rx_req = sbd_trn_valid & (rx_op == CD_SB_TRAIN_REQ);
  wire rx_req_retrain = rx_pay[REQ_RETRAIN_BIT];
  wire rx_result = sbd_trn_valid & (rx_op == CD_SB_LANE_RESULT);
  wire rx_loss = sbd_trn_valid & ((rx_op == CD_SB_LINK_DOWN) | (rx_op == CD_SB_RESET));
  wire rx_taken = sbd_trn_valid & (rx_op == CD_SB_REQ_TAKEN);
  wire [EPOCH_W-1:0] rx_epoch = rx_pay[REQ_EPOCH_LSB+:EPOCH_W];
  wire [EPOCH_W-1:0] rx_epoch_ahead = rx_epoch - trn_epoch;
  wire rx_req_newer = (rx_epoch_ahead != {EPOCH_W{1'b0}}) & ~rx_epoch_ahead[EPOCH_W-1];

  assign trn_sbd_ready = 1'b1;

  // cd_sbd drops the training frames it holds from before each step end we
  // queue. Bit 0 answers a link-down notice, which cd_sbd counts.
  wire [MSG_W-1:0] step_end_msg = {CD_SB_TRAIN_DONE, {(PAY_W - 1) {1'b0}}, rx_loss};

  // Partner's request and lane result
  reg                         prt_req_have;
  reg                         prt_llr;
  reg  [                 1:0] prt_width;
  reg                         prt_spare;
  reg                         prt_fec;
  reg  [         EPOCH_W-1:0] prt_epoch;
  reg                         prt_res_have;
  reg  [           LANES-1:0] prt_good;
  wire [         EPOCH_W-1:0] prt_epoch_ahead = prt_epoch - trn_epoch;
  wire                        prt_req_newer = (prt_epoch_ahead != {EPOCH_W{1'b0}}) &
      ~prt_epoch_ahead[EPOCH_W-1];

  // Own side of the negotiation
  reg                         own_llr;
  reg  [                 1:0] own_width;
  reg                         own_spare;
  reg                         own_fec;
  reg                         neg_fec;
  reg  [                 1:0] neg_width;
  reg                         neg_spare;
  reg  [           LANES-1:0] own_good;
  reg  [           LANES-1:0] own_good_far;
  reg                         own_reversed;

  // Maps
  reg  [DATA_LANES*IDX_W-1:0] map_tx;
  reg  [DATA_LANES*IDX_W-1:0] map_far;
  reg  [DATA_LANES*IDX_W-1:0] map_rx;
  reg  [     LANES*IDX_W-1:0] map_far_to_rx;
  reg  [           CNT_W-1:0] map_tx_cnt;
  reg  [           CNT_W-1:0] map_far_cnt;
  reg  [           IDX_W-1:0] map_lane;
  reg  [                 1:0] map_tx_width;
  reg  [                 1:0] map_rx_width;

  // Outgoing message queue
  reg                         q_push;
  reg  [           MSG_W-1:0] q_msg;
  reg  [           PAY_W-1:0] req_pay;
  reg  [           PAY_W-1:0] res_pay;
  // verilator lint_off UNUSEDSIGNAL
  // Room and occupancy are watched by the checker only.
  wire                        q_room;
  wire [     QUEUE_CNT_W-1:0] q_count;
  // verilator lint_on UNUSEDSIGNAL

  cd_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_msg_q (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (q_push),
      .in_ready (q_room),
      .in_data  (q_msg),
      .out_valid(trn_sbd_valid),
      .out_ready(sbd_trn_ready),
      .out_data (trn_sbd_msg),
      .count    (q_count)
  );

  // Lane test summary: far lane numbers of the good receive lanes, and
  // reversal when the lowest aligned lane carries a higher far lane than the
  // highest one
  reg     [LANES-1:0] sum_good;
  reg     [LANES-1:0] sum_good_far;
  reg                 sum_reversed;
  reg     [IDX_W-1:0] sum_first_id;
  reg     [IDX_W-1:0] sum_last_id;
  reg                 sum_found;
  integer             q;

  always @(*) begin
    sum_good     = lan_trn_ltest_ok & lan_trn_align_ok;
    sum_good_far = {LANES{1'b0}};
    sum_first_id = {IDX_W{1'b0}};
    sum_last_id  = {IDX_W{1'b0}};
    sum_found    = 1'b0;
    for (q = 0; q < LANES; q = q + 1) begin
      if (sum_good[q]) begin
        sum_good_far = sum_good_far | ({{(LANES - 1) {1'b0}}, 1'b1} << lan_trn_align_id[q*IDX_W+:IDX_W]);
      end
      if (lan_trn_align_ok[q]) begin
        if (!sum_found) begin
          sum_first_id = lan_trn_align_id[q*IDX_W+:IDX_W];
        end
        sum_last_id = lan_trn_align_id[q*IDX_W+:IDX_W];
        sum_found   = 1'b1;
      end
    end
    sum_reversed = sum_found & (sum_first_id > sum_last_id);
  end

  // Payloads
  always @(*) begin
    req_pay                         = {PAY_W{1'b0}};
    req_pay[REQ_LLR_BIT]            = trn_llr;
    req_pay[REQ_WIDTH_LSB+:2]       = clamp_width(cfg_width);
    req_pay[REQ_SPARE_BIT]          = cfg_spare_en;
    req_pay[REQ_RETRAIN_BIT]        = trn_retraining;
    req_pay[REQ_FEC_BIT]            = reg_trn_fec_en;
    req_pay[REQ_EPOCH_LSB+:EPOCH_W] = trn_epoch;
    res_pay                         = {PAY_W{1'b0}};
    res_pay[LANES-1:0]              = sum_good_far;
    res_pay[RES_REVERSED_BIT]       = sum_reversed;
  end

  // Width from the number of usable lanes and both dies' limits
  function automatic [1:0] width_code;
    input [CNT_W-1:0] lanes;
    input [1:0] limit;
    reg [1:0] fit;
    begin
      if (lanes >= X16_LANES) begin
        fit = CD_WIDTH_X16;
      end else if (lanes >= X8_LANES) begin
        fit = CD_WIDTH_X8;
      end else begin
        fit = CD_WIDTH_X4;
      end
      width_code = (limit > fit) ? limit : fit;
    end
  endfunction

  function automatic [1:0] clamp_width;
    input [1:0] width;
    begin
      clamp_width = (width > CD_WIDTH_X4) ? CD_WIDTH_X4 : width;
    end
  endfunction

  // One map step per cycle: lane map_lane joins the transmit map and the
  // partner's transmit map when it is good and allowed
  wire map_spare_ok = (map_lane < DATA_LANES[IDX_W-1:0]) | neg_spare;
  wire map_tx_take = prt_good[map_lane] & map_spare_ok & (map_tx_cnt < X16_LANES);
  wire map_far_take = own_good_far[map_lane] & map_spare_ok & (map_far_cnt < X16_LANES);
  wire [IDX_W-1:0] map_lane_far = lan_trn_align_id[map_lane*IDX_W+:IDX_W];

  reg [DATA_LANES*IDX_W-1:0] map_rx_next;
  reg [DATA_LANES*IDX_W-1:0] map_tx_final;
  reg [IDX_W-1:0] map_far_lane;
  integer l;

  always @(*) begin
    map_rx_next  = {(DATA_LANES * IDX_W) {1'b1}};
    map_tx_final = {(DATA_LANES * IDX_W) {1'b1}};
    for (l = 0; l < DATA_LANES; l = l + 1) begin
      map_far_lane = map_far[l*IDX_W+:IDX_W];
      if (l[CNT_W-1:0] < map_far_cnt) begin
        map_rx_next[l*IDX_W+:IDX_W] = map_far_to_rx[map_far_lane*IDX_W+:IDX_W];
      end
      if (l[CNT_W-1:0] < map_tx_cnt) begin
        map_tx_final[l*IDX_W+:IDX_W] = map_tx[l*IDX_W+:IDX_W];
      end
    end
  end

  reg [CNT_W-1:0] map_tx_used;
  reg [CNT_W-1:0] map_rx_used;
  reg [DATA_LANES*IDX_W-1:0] map_rx_trim;
  reg [DATA_LANES*IDX_W-1:0] map_tx_trim;

  // Lanes beyond the width are unmapped
  always @(*) begin
    case (map_tx_width)
      CD_WIDTH_X16: map_tx_used = X16_LANES;
      CD_WIDTH_X8:  map_tx_used = X8_LANES;
      default:      map_tx_used = X4_LANES;
    endcase
    case (map_rx_width)
      CD_WIDTH_X16: map_rx_used = X16_LANES;
      CD_WIDTH_X8:  map_rx_used = X8_LANES;
      default:      map_rx_used = X4_LANES;
    endcase
    map_rx_trim = map_rx;
    map_tx_trim = map_tx;
    for (l = 0; l < DATA_LANES; l = l + 1) begin
      if (l[CNT_W-1:0] >= map_tx_used) begin
        map_tx_trim[l*IDX_W+:IDX_W] = NO_LANE;
      end
      if (l[CNT_W-1:0] >= map_rx_used) begin
        map_rx_trim[l*IDX_W+:IDX_W] = NO_LANE;
      end
    end
  end

  // A wake that cannot use the saved maps falls back to a retrain with the
  // lane test. A lane that is dead before ALIGN ends has not locked again,
  // and one that dies later stalls deskew here or SYNC at the partner, which
  // the limit on MARKER and SYNC catches.
  wire trn_resume_settled = (trn_state == ST_ALIGN) & (lan_trn_align_ok != {LANES{1'b0}}) &
      (trn_wait == ALIGN_SETTLE);
  wire trn_resume_fail = trn_resume &
      ((trn_resume_settled & trn_resume_miss) | (trn_resume_wait == RESUME_LIMIT));

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      trn_resume_miss <= 1'b0;
      trn_resume_wait <= {RESUME_W{1'b0}};
    end else begin
      trn_resume_miss <= ((own_good & ~lan_trn_align_ok) != {LANES{1'b0}});
      if (trn_resume && ((trn_state == ST_MARKER) || (trn_state == ST_SYNC))) begin
        trn_resume_wait <= trn_resume_wait + 1'b1;
      end else begin
        trn_resume_wait <= {RESUME_W{1'b0}};
      end
    end
  end

  // Lanes just asked for. pwr_trn_lanes_up is registered twice in cd_pwr, so
  // after a lane is added to trn_pwr_lane_en (a retrain from a narrower map,
  // or a wake) it still reports the old lanes for two cycles. PLL waits out
  // LANE_SETTLE cycles before it trusts it.
  reg  [LANES-1:0] trn_lane_en_q;
  reg  [      2:0] trn_lane_settle;
  wire             trn_lane_added = (trn_pwr_lane_en & ~trn_lane_en_q) != {LANES{1'b0}};
  wire             trn_lanes_ready = pwr_trn_lanes_up & ~trn_lane_added & (trn_lane_settle == LANE_SETTLE);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      trn_lane_en_q   <= {LANES{1'b0}};
      trn_lane_settle <= 3'd0;
    end else begin
      trn_lane_en_q <= trn_pwr_lane_en;
      if (trn_lane_added) begin
        trn_lane_settle <= 3'd0;
      end else if (trn_lane_settle != LANE_SETTLE) begin
        trn_lane_settle <= trn_lane_settle + 1'b1;
      end
    end
  end

  // Link state machine
  wire trn_training = (trn_state != ST_DOWN) & (trn_state != ST_ACTIVE) & (trn_state != ST_SLEEP);
  wire trn_timeout = trn_training & (trn_timer == {TIMEOUT_W{1'b1}});
  wire trn_map_fail = (map_tx_cnt < X4_LANES) | (map_far_cnt < X4_LANES);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      trn_state         <= ST_DOWN;
      trn_timer         <= {TIMEOUT_W{1'b0}};
      trn_wait          <= {WAIT_W{1'b0}};
      trn_llr           <= 1'b1;
      trn_retraining    <= 1'b0;
      trn_resume        <= 1'b0;
      trn_keep          <= 1'b0;
      trn_epoch         <= {EPOCH_W{1'b0}};
      trn_init_pulse    <= 1'b0;
      trn_retrain_pulse <= 1'b0;
      prt_req_have      <= 1'b0;
      prt_llr           <= 1'b0;
      prt_width         <= CD_WIDTH_X16;
      prt_spare         <= 1'b0;
      prt_fec           <= 1'b0;
      prt_epoch         <= {EPOCH_W{1'b0}};
      prt_res_have      <= 1'b0;
      prt_good          <= {LANES{1'b0}};
      own_llr           <= 1'b0;
      own_width         <= CD_WIDTH_X16;
      own_spare         <= 1'b0;
      own_fec           <= 1'b0;
      neg_fec           <= 1'b0;
      neg_width         <= CD_WIDTH_X16;
      neg_spare         <= 1'b0;
      own_good          <= {LANES{1'b0}};
      own_good_far      <= {LANES{1'b0}};
      own_reversed      <= 1'b0;
      map_tx            <= {(DATA_LANES * IDX_W) {1'b1}};
      map_far           <= {(DATA_LANES * IDX_W) {1'b1}};
      map_rx            <= {(DATA_LANES * IDX_W) {1'b1}};
      map_far_to_rx     <= {(LANES * IDX_W) {1'b1}};
      map_tx_cnt        <= {CNT_W{1'b0}};
      map_far_cnt       <= {CNT_W{1'b0}};
      map_lane          <= {IDX_W{1'b0}};
      map_tx_width      <= CD_WIDTH_X16;
      map_rx_width      <= CD_WIDTH_X16;
      q_push            <= 1'b0;
      q_msg             <= {MSG_W{1'b0}};
    end else begin
      trn_init_pulse    <= 1'b0;
      trn_retrain_pulse <= 1'b0;
      q_push            <= 1'b0;
      // Step timer. Every entry to PLL below clears it, so each attempt gets
      // the whole time-out however it started.
      trn_timer         <= trn_training ? trn_timer + 1'b1 : {TIMEOUT_W{1'b0}};

      // A wake from SLEEP reuses the lane maps, and any other start does not
      if ((trn_state != ST_SLEEP) && (trn_state != ST_PLL) && (trn_state != ST_ALIGN) &&
          (trn_state != ST_MARKER) && (trn_state != ST_SYNC)) begin
        trn_resume <= 1'b0;
      end

      // Lane results count only while we wait for them
      if (rx_result && ((trn_state == ST_LTEST) || (trn_state == ST_RESULT))) begin
        prt_res_have <= 1'b1;
        prt_good     <= rx_pay[LANES-1:0];
      end

      // A TRAIN written during training is kept until the partner takes our
      // request or answers it, so that a LINK_DOWN already on its way cannot
      // drop it. A notice of an earlier attempt has another epoch.
      if (trn_train_write) begin
        trn_keep <= 1'b1;
      end else if (rx_taken && (rx_epoch == trn_epoch) && trn_training) begin
        trn_keep <= 1'b0;
      end

      if (trn_down_evt || rx_loss) begin
        // Link loss. Our LINK_DOWN ends the step as well.
        q_push <= 1'b1;
        if (trn_down_evt && (trn_state != ST_DOWN)) begin
          q_msg <= {CD_SB_LINK_DOWN, step_end_msg[PAY_W-1:0]};
        end else begin
          q_msg <= step_end_msg;
        end
        // A loss reported while a written TRAIN is still kept is the partner's
        // sideband restarting (both dies do so after power-up) or its LINK_DOWN
        // overtaking the TRAIN, so we send our request again rather than drop
        // the TRAIN. This includes a TRAIN written in the same cycle, and a
        // loss in SLEEP or during a wake, which then becomes a full training.
        // Once the partner took the request, a loss ends that training and we
        // go DOWN, as a retrain does.
        if (!trn_down_evt && (trn_keep || trn_train_write)) begin
          if (!trn_training) begin
            trn_epoch <= trn_epoch + 1'b1;
          end
          trn_keep  <= 1'b1;
          trn_timer <= {TIMEOUT_W{1'b0}};
          trn_state <= ST_PLL;
        end else begin
          trn_state <= ST_DOWN;
          trn_keep  <= 1'b0;
        end
        trn_llr        <= 1'b1;
        trn_retraining <= 1'b0;
        trn_resume     <= 1'b0;
        prt_req_have   <= 1'b0;
        prt_res_have   <= 1'b0;
      end else if (rx_req && !((trn_state == ST_DOWN) && rx_req_retrain) &&
                   ((trn_state == ST_DOWN) || (trn_state == ST_PLL) ||
                    (trn_state == ST_REQ) || rx_req_newer)) begin
        // Partner's request: record it, and restart our own training when it
        // belongs to a newer attempt than the one we run. In DOWN a retrain
        // request is stale, because the partner has not yet had our LINK_DOWN.
        prt_req_have <= 1'b1;
        prt_llr      <= rx_pay[REQ_LLR_BIT];
        prt_width    <= clamp_width(rx_pay[REQ_WIDTH_LSB+:2]);
        prt_spare    <= rx_pay[REQ_SPARE_BIT];
        prt_fec      <= rx_pay[REQ_FEC_BIT];
        prt_epoch    <= rx_epoch;
        trn_resume   <= 1'b0;

        // A request that takes us out of ACTIVE, SLEEP or a wake is a retrain
        if ((trn_state == ST_ACTIVE) || (trn_state == ST_SLEEP) || trn_resume) begin
          trn_retrain_pulse <= 1'b1;
        end

        if (trn_state == ST_DOWN) begin
          if (cfg_auto_train || trn_train_write) begin
            trn_epoch <= rx_epoch;
            trn_state <= ST_PLL;
          end
        end else if (trn_state == ST_PLL) begin
          // No request of ours has gone out in this step yet, so the one we
          // send can carry the newer epoch at once
          if (rx_req_newer) begin
            trn_epoch <= rx_epoch;
          end
        end else if (trn_state != ST_REQ) begin
          if (trn_state == ST_ACTIVE) begin
            trn_retraining    <= 1'b1;
          end
          trn_epoch    <= rx_epoch;
          prt_res_have <= 1'b0;
          trn_resume   <= 1'b0;
          trn_timer    <= {TIMEOUT_W{1'b0}};
          q_push       <= 1'b1;
          q_msg        <= step_end_msg;
          trn_state    <= ST_PLL;
        end
      end else if (trn_timeout || trn_resume_fail) begin
        // A step that does not finish restarts training. A retrain stays a
        // retrain, because only a reset, LINK_DOWN or OFF may reset the link
        // layers. A failed wake becomes a retrain here, so it is counted.
        trn_retrain_pulse <= trn_resume;
        trn_resume   <= 1'b0;
        trn_epoch    <= trn_epoch + 1'b1;
        trn_timer    <= {TIMEOUT_W{1'b0}};
        prt_res_have <= 1'b0;
        q_push       <= 1'b1;
        q_msg        <= step_end_msg;
        trn_state    <= ST_PLL;
      end else begin
        case (trn_state)
          ST_DOWN: begin
            if (trn_train_evt) begin
              trn_epoch <= (prt_req_have && (prt_epoch > trn_epoch)) ? prt_epoch + 1'b1 :
                  trn_epoch + 1'b1;
              trn_keep <= 1'b1;
              trn_state <= ST_PLL;
            end
          end

          ST_PLL: begin
            if (trn_lanes_ready && trn_resume) begin
              trn_wait  <= {WAIT_W{1'b0}};
              trn_state <= ST_ALIGN;
            end else if (trn_lanes_ready) begin
              own_llr   <= trn_llr;
              own_width <= clamp_width(cfg_width);
              own_spare <= cfg_spare_en;
              own_fec   <= reg_trn_fec_en;
              q_push    <= 1'b1;
              q_msg     <= {CD_SB_TRAIN_REQ, req_pay};
              trn_state <= ST_REQ;
            end
          end

          // A request of a newer epoch than ours comes from a partner that
          // may have restarted after it took our request, and it then waits
          // for one of the new attempt. We join that attempt from PLL, so our
          // request of its epoch follows a step end, and the partner's request
          // stays recorded for the next pass through REQ.
          ST_REQ: begin
            if (prt_req_have && prt_req_newer) begin
              trn_epoch <= prt_epoch;
              trn_timer <= {TIMEOUT_W{1'b0}};
              q_push    <= 1'b1;
              q_msg     <= step_end_msg;
              trn_state <= ST_PLL;
            end else if (prt_req_have) begin
              prt_req_have   <= 1'b0;
              trn_keep       <= 1'b0;
              trn_init_pulse <= own_llr | prt_llr;
              neg_width      <= (own_width > prt_width) ? own_width : prt_width;
              neg_spare      <= own_spare & prt_spare;
              // The FEC mode follows only a link-layer initialisation, and the
              // lanes of both directions are quiet here
              if (own_llr || prt_llr) begin
                neg_fec <= own_fec | prt_fec;
              end
              trn_wait  <= {WAIT_W{1'b0}};
              trn_state <= ST_ALIGN;
            end
          end

          ST_ALIGN: begin
            if (lan_trn_align_ok != {LANES{1'b0}}) begin
              trn_wait <= trn_wait + 1'b1;
              if (trn_wait == ALIGN_SETTLE) begin
                trn_wait  <= {WAIT_W{1'b0}};
                trn_state <= trn_resume ? ST_MARKER : ST_LTEST;
              end
            end
          end

          ST_LTEST: begin
            if (lan_trn_ltest_done) begin
              own_good     <= sum_good;
              own_good_far <= sum_good_far;
              own_reversed <= sum_reversed;
              q_push       <= 1'b1;
              q_msg        <= {CD_SB_LANE_RESULT, res_pay};
              trn_state    <= ST_RESULT;
            end
          end

          ST_RESULT: begin
            if (prt_res_have) begin
              prt_res_have  <= 1'b0;
              map_tx_cnt    <= {CNT_W{1'b0}};
              map_far_cnt   <= {CNT_W{1'b0}};
              map_lane      <= {IDX_W{1'b0}};
              map_far_to_rx <= {(LANES * IDX_W) {1'b1}};
              trn_state     <= ST_MAP;
            end
          end

          ST_MAP: begin
            if (map_tx_take) begin
              map_tx[map_tx_cnt[IDX_W-2:0]*IDX_W+:IDX_W] <= map_lane;
              map_tx_cnt <= map_tx_cnt + 1'b1;
            end
            if (map_far_take) begin
              map_far[map_far_cnt[IDX_W-2:0]*IDX_W+:IDX_W] <= map_lane;
              map_far_cnt <= map_far_cnt + 1'b1;
            end
            if (own_good[map_lane]) begin
              map_far_to_rx[map_lane_far*IDX_W+:IDX_W] <= map_lane;
            end
            map_lane <= map_lane + 1'b1;
            if (map_lane == LAST_LANE) begin
              trn_state <= ST_WIDTH;
            end
          end

          ST_WIDTH: begin
            if (trn_map_fail) begin
              trn_epoch <= trn_epoch + 1'b1;
              trn_timer <= {TIMEOUT_W{1'b0}};
              q_push    <= 1'b1;
              q_msg     <= step_end_msg;
              trn_state <= ST_PLL;
            end else begin
              map_tx       <= map_tx_final;
              map_rx       <= map_rx_next;
              map_tx_width <= width_code(map_tx_cnt, neg_width);
              map_rx_width <= width_code(map_far_cnt, neg_width);
              trn_wait     <= {WAIT_W{1'b0}};
              trn_state    <= ST_MARKER;
            end
          end

          ST_MARKER: begin
            if (lan_trn_deskew_ok) begin
              trn_wait <= trn_wait + 1'b1;
              if (trn_wait == MARKER_HOLD) begin
                trn_state <= ST_SYNC;
              end
            end
          end

          ST_SYNC: begin
            if (lan_trn_sync_ok) begin
              trn_llr        <= 1'b0;
              trn_retraining <= 1'b0;
              trn_resume     <= 1'b0;
              trn_keep       <= 1'b0;
              q_push         <= 1'b1;
              q_msg          <= step_end_msg;
              trn_state      <= ST_ACTIVE;
            end
          end

          // TRAIN while ACTIVE retrains. The partner's LINK_DOWN may still be
          // on the sideband, and it then finds us waiting for a request rather
          // than ACTIVE, so the TRAIN is not lost in DOWN.
          ST_ACTIVE: begin
            if (pwr_trn_sleep) begin
              trn_state <= ST_SLEEP;
            end else if (trn_retrain_go || trn_train_write) begin
              trn_keep          <= trn_train_write;
              trn_retraining    <= 1'b1;
              trn_retrain_pulse <= 1'b1;
              trn_epoch         <= trn_epoch + 1'b1;
              q_push            <= 1'b1;
              q_msg             <= step_end_msg;
              trn_state         <= ST_PLL;
            end
          end

          // Leaving SLEEP relocks the lanes and repeats ALIGN and MARKER on the
          // saved maps, without TRAIN_REQ, so link-layer state is kept
          ST_SLEEP: begin
            if (!pwr_trn_sleep) begin
              trn_retraining <= 1'b1;
              trn_resume     <= 1'b1;
              trn_state      <= ST_PLL;
            end
          end

          default: trn_state <= ST_DOWN;
        endcase
      end
    end
  end

  // Lane modes
  reg [2:0] trn_mode;
  always @(*) begin
    case (trn_state)
      ST_ALIGN:                              trn_mode = CD_LMODE_ALIGN;
      ST_LTEST, ST_RESULT, ST_MAP, ST_WIDTH: trn_mode = CD_LMODE_LTEST;
      ST_MARKER:                             trn_mode = CD_LMODE_MARKER;
      ST_SYNC, ST_ACTIVE:                    trn_mode = CD_LMODE_DATA;
      default:                               trn_mode = CD_LMODE_QUIET;
    endcase
  end

  // Reported link state
  reg [2:0] trn_lstate;
  always @(*) begin
    case (trn_state)
      ST_DOWN:   trn_lstate = CD_LST_DOWN;
      ST_ACTIVE: trn_lstate = CD_LST_ACTIVE;
      ST_SLEEP:  trn_lstate = CD_LST_SLEEP;
      ST_PLL:    trn_lstate = trn_retraining ? CD_LST_RETRAIN : CD_LST_WAIT_PLL;
      default:   trn_lstate = trn_retraining ? CD_LST_RETRAIN : CD_LST_TRAIN;
    endcase
  end

  assign trn_lan_tx_mode = trn_mode;
  assign trn_lan_rx_mode = trn_mode;
  assign trn_lan_tx_map  = map_tx_trim;
  assign trn_lan_rx_map  = map_rx_trim;

  // Run-time width change
  wire             trn_wch_active = (trn_state == ST_ACTIVE);
  wire [      1:0] trn_wch_tx_width;
  wire [      1:0] trn_wch_run_width;
  wire [      1:0] trn_wch_rx_width;
  wire [LANES-1:0] trn_wch_lane_mask;

  cd_trn_wch #(
      .LANES     (LANES),
      .DATA_LANES(DATA_LANES),
      .IDX_W     (IDX_W),
      .EPOCH_W   (EPOCH_W)
  ) u_wch (
      .lclk             (lclk),
      .lrst_n           (lrst_n),
      .wch_active       (trn_wch_active),
      .wch_epoch        (trn_epoch),
      .wch_tx_trained   (map_tx_width),
      .wch_rx_trained   (map_rx_width),
      .wch_tx_map       (map_tx_trim),
      .pwr_trn_width    (pwr_trn_width),
      .pwr_trn_lanes_up (pwr_trn_lanes_up),
      .trn_pwr_narrow   (trn_pwr_narrow),
      .trn_pck_wlm_valid(trn_pck_wlm_valid),
      .trn_pck_wlm_data (trn_pck_wlm_data),
      .pck_trn_wlm_ready(pck_trn_wlm_ready),
      .upk_trn_wlm_valid(upk_trn_wlm_valid),
      .upk_trn_wlm_width(upk_trn_wlm_width),
      .upk_trn_wlm_epoch(upk_trn_wlm_epoch),
      .rtx_trn_wlm_done (rtx_trn_wlm_done),
      .wch_tx_width     (trn_wch_tx_width),
      .wch_run_width    (trn_wch_run_width),
      .wch_rx_width     (trn_wch_rx_width),
      .wch_lane_mask    (trn_wch_lane_mask)
  );

  assign trn_lan_tx_width = trn_wch_active ? trn_wch_tx_width : map_tx_width;
  assign trn_lan_rx_width = trn_wch_active ? trn_wch_rx_width : map_rx_width;
  assign trn_lan_tx_run_width = trn_wch_active ? trn_wch_run_width : map_tx_width;
  // Training drives every lane, because the lane test must see them all and a
  // wake checks every good lane again in ALIGN. ACTIVE and SLEEP keep only the
  // lanes of the map, and the others stay in electrical idle.
  wire trn_lanes_mapped = trn_wch_active | (trn_state == ST_SLEEP);

  assign trn_pwr_lane_en = (trn_state == ST_DOWN) ? {LANES{1'b0}} :
      trn_lanes_mapped ? trn_wch_lane_mask : {LANES{1'b1}};
  assign trn_link_up = (trn_state == ST_ACTIVE);
  assign trn_link_init = trn_init_pulse;
  assign trn_link_lost = trn_llr | trn_init_pulse;
  assign trn_reg_lstate = trn_lstate;
  assign trn_reg_tx_width = trn_lan_tx_width;
  assign trn_reg_rx_width = trn_lan_rx_width;
  assign trn_reg_good = own_good;
  assign trn_reg_rx_map = map_rx_trim;
  assign trn_reg_reversed = own_reversed;
  assign trn_reg_retrain = trn_retrain_pulse;
  assign trn_fec_on = neg_fec;

endmodule
