// Link-domain half of the register block on the free-running lclk. It turns
// the TRAIN and RETRAIN toggles and the DISABLE level into pulses for cd_trn,
// collects link status and error pulses for the status crossing, and keeps
// the event counters, which it returns one at a time on request. It is reset
// only with the auxiliary domain, so the counters survive a reset of the link
// domain alone. Because that reset clears the link units between lclk edges,
// everything taken from them passes a cd_sync first. TRAIN and DISABLE are
// held while the core clock gate is closed, in flops reset with cd_trn.

module cd_reg_link #(
    parameter integer LANES   = 18,
    parameter integer MAP_W   = 80,
    parameter integer CLASSES = 5,
    parameter integer STS_W   = 115
) (
    input  wire               lclk,
    input  wire               rst_n,
    input  wire               lnk_rst_n,
    input  wire               link_clk_en,
    input  wire               link_train_tog,
    input  wire               link_retrain_tog,
    input  wire               link_disable,
    output wire               cfg_train,
    output wire               cfg_retrain,
    output wire               cfg_disable,
    input  wire [        2:0] trn_reg_lstate,
    input  wire [        1:0] trn_reg_tx_width,
    input  wire [        1:0] trn_reg_rx_width,
    input  wire [  LANES-1:0] trn_reg_good,
    input  wire [  MAP_W-1:0] trn_reg_rx_map,
    input  wire               trn_reg_reversed,
    input  wire               trn_reg_retrain,
    input  wire               trn_fec_on,
    input  wire [CLASSES-1:0] pck_reg_tx_msg,
    input  wire [CLASSES-1:0] upk_reg_rx_msg,
    input  wire               upk_reg_proto_err,
    input  wire [        6:0] rtx_reg_evt,
    input  wire [  LANES-1:0] lan_reg_lane_err,
    input  wire               axs_reg_slverr,
    input  wire               stm_reg_cut,
    input  wire               fec_reg_end,
    input  wire [        3:0] fec_reg_corrected,
    input  wire               fec_reg_uncorr,
    input  wire               pwr_reg_wake_valid,
    input  wire [       15:0] pwr_reg_wake_lat,
    output wire               sts_send,
    output wire [  STS_W-1:0] sts_data,
    input  wire               sts_busy,
    input  wire               cnt_req_valid,
    input  wire [        5:0] cnt_req_index,
    output wire               cnt_rsp_send,
    output wire [       31:0] cnt_rsp_data,
    input  wire               cnt_rsp_busy
);

  `include "cd_reg_defs.vh"

  localparam integer EVENTS = 2 * CLASSES + 8 + LANES;
  localparam integer ENTRIES = EVENTS + 5;
  localparam integer WAKE_LAST_INDEX = EVENTS;
  localparam integer WAKE_MAX_INDEX = EVENTS + 1;
  localparam integer WAKES_INDEX = EVENTS + 2;
  localparam integer FEC_CORR_INDEX = EVENTS + 3;
  localparam integer FEC_UNCORR_INDEX = EVENTS + 4;
  localparam integer EVT_TX_FLITS = 0;
  localparam integer EVT_RX_FLITS = 1;
  localparam integer EVT_CRC = 2;
  localparam integer EVT_NAK_TX = 3;
  localparam integer EVT_NAK_RX = 4;
  localparam integer EVT_REPLAY = 5;
  localparam integer EVT_TIMEOUT = 6;

  localparam integer IN_W = 3 + 2 + 2 + LANES + MAP_W + 3 + 2 * CLASSES + 1 + 7 + LANES + 2 + 6 +
      17;

  // Inputs from the link units
  wire                   link_in_reset;
  wire                   link_run;
  wire    [    IN_W-1:0] link_in_s;
  wire    [         2:0] link_lstate;
  wire    [         1:0] link_tx_width;
  wire    [         1:0] link_rx_width;
  wire    [   LANES-1:0] link_good;
  wire    [   MAP_W-1:0] link_rx_map;
  wire                   link_reversed;
  wire                   link_retrain;
  wire                   link_fec_on;
  wire    [ CLASSES-1:0] link_tx_msg;
  wire    [ CLASSES-1:0] link_rx_msg;
  wire                   link_proto_err;
  wire    [         6:0] link_rtx_evt;
  wire    [   LANES-1:0] link_lane_err;
  wire                   link_slverr;
  wire                   link_cut;
  wire                   link_fec_end_s;
  wire    [         3:0] link_fec_corrected;
  wire                   link_fec_uncorr;
  wire                   link_wake_valid_s;
  wire    [        15:0] link_wake_lat_s;
  wire                   link_fec_end;
  wire                   link_wake_valid;

  reg                    link_train_prev;
  reg                    link_retrain_prev;
  reg                    link_disable_prev;
  reg                    link_retrain_q;
  wire                   link_train_new;
  wire                   link_disable_rise;
  wire                   link_train_taken;
  wire                   link_disable_taken;
  wire                   link_train_want_next;
  wire                   link_disable_want_next;
  wire                   link_train_seen_next;
  wire                   link_disable_seen_next;
  reg                    link_train_want;
  reg                    link_train_seen;
  reg                    link_train_q;
  reg                    link_disable_want;
  reg                    link_disable_seen;
  reg                    link_disable_q;
  reg     [         2:0] link_lstate_prev;
  wire                   link_down_evt;
  wire    [CD_ERR_W-1:0] link_err_now;
  reg     [CD_ERR_W-1:0] link_err_acc;
  wire    [  EVENTS-1:0] link_events;
  reg     [        31:0] link_cnt          [0:ENTRIES-1];
  reg                    link_rsp_send_q;
  reg     [        31:0] link_rsp_data_q;
  wire    [        31:0] link_wake_lat;
  integer                entry;

  // Input synchronizers. A reset of the link domain alone clears the units
  // that drive these inputs at any time, so each bit is treated as an
  // asynchronous input. link_run falls with the same delay, and masks the
  // multi-bit fields that a reset could leave half old and half new.
  cd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_lnk_rst_sync (
      .clk  (lclk),
      .rst_n(rst_n),
      .d    (~lnk_rst_n),
      .q    (link_in_reset)
  );

  assign link_run = ~link_in_reset;

  cd_sync #(
      .WIDTH      (IN_W),
      .RESET_VALUE({IN_W{1'b0}})
  ) u_in_sync (
      .clk  (lclk),
      .rst_n(rst_n),
      .d    ({
        trn_reg_lstate,
        trn_reg_tx_width,
        trn_reg_rx_width,
        trn_reg_good,
        trn_reg_rx_map,
        trn_reg_reversed,
        trn_reg_retrain,
        trn_fec_on,
        pck_reg_tx_msg,
        upk_reg_rx_msg,
        upk_reg_proto_err,
        rtx_reg_evt,
        lan_reg_lane_err,
        axs_reg_slverr,
        stm_reg_cut,
        fec_reg_end,
        fec_reg_corrected,
        fec_reg_uncorr,
        pwr_reg_wake_valid,
        pwr_reg_wake_lat
      }),
      .q    (link_in_s)
  );

  assign {link_lstate, link_tx_width, link_rx_width, link_good, link_rx_map, link_reversed,
          link_retrain, link_fec_on, link_tx_msg, link_rx_msg, link_proto_err, link_rtx_evt,
          link_lane_err, link_slverr, link_cut, link_fec_end_s, link_fec_corrected,
          link_fec_uncorr, link_wake_valid_s, link_wake_lat_s} = link_in_s;

  assign link_fec_end = link_fec_end_s & link_run;
  assign link_wake_valid = link_wake_valid_s & link_run;

  // Control pulses
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      link_train_prev   <= 1'b0;
      link_retrain_prev <= 1'b0;
      link_disable_prev <= 1'b0;
      link_retrain_q    <= 1'b0;
    end else begin
      link_train_prev   <= link_train_tog;
      link_retrain_prev <= link_retrain_tog;
      link_disable_prev <= link_disable;
      link_retrain_q    <= link_retrain_tog ^ link_retrain_prev;
    end
  end

  assign link_train_new = link_train_tog ^ link_train_prev;
  assign link_disable_rise = link_disable & ~link_disable_prev;

  // TRAIN and DISABLE into the gated core clock. The latch of the gate passes
  // an edge exactly when link_clk_en is high at that edge, so a pulse seen
  // with the enable high has been taken. The seen flags copy the last value
  // cd_trn sampled, because cd_trn acts on a rising edge only: a new pulse
  // waits until cd_trn has sampled a low after the previous one. A DISABLE
  // drops a TRAIN that has not been taken (as a later DISABLE would undo
  // it), and a TRAIN written after a DISABLE waits until the DISABLE is
  // taken. Once taken, cfg_disable follows the DISABLE bit again. These flops
  // share cd_trn's reset, so a write that meets a link reset is lost with the
  // state it would have changed.
  assign link_train_taken = link_clk_en & link_train_q;
  assign link_disable_taken = link_clk_en & link_disable_q & link_disable_want;
  assign link_train_want_next = ~link_disable_rise &
      (link_train_new | (link_train_want & ~link_train_taken));
  assign link_disable_want_next = link_disable_rise | (link_disable_want & ~link_disable_taken);
  assign link_train_seen_next = link_clk_en ? link_train_q : link_train_seen;
  assign link_disable_seen_next = link_clk_en ? link_disable_q : link_disable_seen;

  always @(posedge lclk or negedge lnk_rst_n) begin
    if (!lnk_rst_n) begin
      link_train_want   <= 1'b0;
      link_train_seen   <= 1'b0;
      link_train_q      <= 1'b0;
      link_disable_want <= 1'b0;
      link_disable_seen <= 1'b0;
      link_disable_q    <= 1'b0;
    end else begin
      link_train_want   <= link_train_want_next;
      link_train_seen   <= link_train_seen_next;
      link_train_q      <= link_train_want_next & ~link_train_seen_next & ~link_disable_want_next;
      link_disable_want <= link_disable_want_next;
      link_disable_seen <= link_disable_seen_next;
      link_disable_q    <= link_disable_want_next ? ~link_disable_seen_next : link_disable;
    end
  end

  assign cfg_train = link_train_q;
  assign cfg_retrain = link_retrain_q;
  assign cfg_disable = link_disable_q;

  // Error pulses, held until the status crossing takes them
  assign link_down_evt = link_run & (link_lstate_prev == CD_LST_ACTIVE) &
      (link_lstate != CD_LST_ACTIVE) & (link_lstate != CD_LST_RETRAIN) &
      (link_lstate != CD_LST_SLEEP);

  assign link_err_now[CD_ERR_CRC_BIT] = link_rtx_evt[EVT_CRC];
  assign link_err_now[CD_ERR_RETRAIN_BIT] = link_retrain;
  assign link_err_now[CD_ERR_LINK_DOWN_BIT] = link_down_evt;
  assign link_err_now[CD_ERR_PROTO_BIT] = link_proto_err;
  assign link_err_now[CD_ERR_SB_BIT] = 1'b0;
  assign link_err_now[CD_ERR_CUT_PKT_BIT] = link_cut;
  assign link_err_now[CD_ERR_SLVERR_BIT] = link_slverr;
  assign link_err_now[CD_ERR_LANE_BIT] = |link_lane_err;

  assign sts_send = 1'b1;
  assign sts_data = {
    link_err_acc | link_err_now,
    link_fec_on,
    link_reversed,
    link_rx_map,
    link_good,
    link_rx_width,
    link_tx_width,
    link_lstate
  };

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      link_lstate_prev <= CD_LST_DOWN;
      link_err_acc     <= {CD_ERR_W{1'b0}};
    end else begin
      link_lstate_prev <= link_run ? link_lstate : CD_LST_DOWN;
      if (!sts_busy) begin
        link_err_acc <= {CD_ERR_W{1'b0}};
      end else begin
        link_err_acc <= link_err_acc | link_err_now;
      end
    end
  end

  // Event counters, in register address order
  assign link_events = {
    link_lane_err,
    link_rtx_evt[EVT_TIMEOUT],
    link_retrain,
    link_rtx_evt[EVT_REPLAY],
    link_rtx_evt[EVT_NAK_RX],
    link_rtx_evt[EVT_NAK_TX],
    link_rtx_evt[EVT_CRC],
    link_rtx_evt[EVT_RX_FLITS],
    link_rtx_evt[EVT_TX_FLITS],
    link_rx_msg,
    link_tx_msg
  };

  assign link_wake_lat = {16'd0, link_wake_lat_s};

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        link_cnt[entry] <= 32'd0;
      end
    end else begin
      for (entry = 0; entry < EVENTS; entry = entry + 1) begin
        if (link_events[entry]) begin
          link_cnt[entry] <= link_cnt[entry] + 32'd1;
        end
      end
      if (link_wake_valid) begin
        link_cnt[WAKE_LAST_INDEX] <= link_wake_lat;
        if (link_wake_lat > link_cnt[WAKE_MAX_INDEX]) begin
          link_cnt[WAKE_MAX_INDEX] <= link_wake_lat;
        end
        link_cnt[WAKES_INDEX] <= link_cnt[WAKES_INDEX] + 32'd1;
      end
      if (link_fec_end) begin
        link_cnt[FEC_CORR_INDEX] <= link_cnt[FEC_CORR_INDEX] + {28'd0, link_fec_corrected};
        if (link_fec_uncorr) begin
          link_cnt[FEC_UNCORR_INDEX] <= link_cnt[FEC_UNCORR_INDEX] + 32'd1;
        end
      end
    end
  end

  // Counter read
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      link_rsp_send_q <= 1'b0;
      link_rsp_data_q <= 32'd0;
    end else begin
      if (cnt_req_valid) begin
        link_rsp_send_q <= 1'b1;
      end else if (!cnt_rsp_busy) begin
        link_rsp_send_q <= 1'b0;
      end
      if (cnt_req_valid) begin
        link_rsp_data_q <= (cnt_req_index < ENTRIES[5:0]) ? link_cnt[cnt_req_index] : 32'd0;
      end
    end
  end

  assign cnt_rsp_send = link_rsp_send_q;
  assign cnt_rsp_data = link_rsp_data_q;

endmodule
