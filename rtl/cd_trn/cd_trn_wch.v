// Run-time width change of the link. The transmit side follows the width that
// cd_pwr asks for, never wider than trained: it wakes the lanes of the new
// width before a widening, hands a width LM with the current epoch to cd_pck
// and drops the lanes above a narrower width only once cd_rtx reports the LM
// acknowledged. The receive side switches on every accepted width LM of the
// current epoch. Only lanes that carry a logical lane below the powered width
// are asked for.

module cd_trn_wch #(
    parameter integer LANES      = 18,
    parameter integer DATA_LANES = 16,
    parameter integer IDX_W      = 5,
    parameter integer EPOCH_W    = 8
) (
    input  wire                        lclk,
    input  wire                        lrst_n,
    input  wire                        wch_active,
    input  wire [         EPOCH_W-1:0] wch_epoch,
    input  wire [                 1:0] wch_tx_trained,
    input  wire [                 1:0] wch_rx_trained,
    input  wire [DATA_LANES*IDX_W-1:0] wch_tx_map,
    input  wire [                 1:0] pwr_trn_width,
    input  wire                        pwr_trn_lanes_up,
    output wire                        trn_pwr_narrow,
    output wire                        trn_pck_wlm_valid,
    output wire [               127:0] trn_pck_wlm_data,
    input  wire                        pck_trn_wlm_ready,
    input  wire                        upk_trn_wlm_valid,
    input  wire [                 1:0] upk_trn_wlm_width,
    input  wire [         EPOCH_W-1:0] upk_trn_wlm_epoch,
    input  wire                        rtx_trn_wlm_done,
    output wire [                 1:0] wch_tx_width,
    output wire [                 1:0] wch_run_width,
    output wire [                 1:0] wch_rx_width,
    output wire [           LANES-1:0] wch_lane_mask
);

  // verilator lint_off UNUSEDPARAM
  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer STATE_W = 2;
  localparam integer WAKE_W = 3;
  localparam integer CNT_W = 5;
  localparam [STATE_W-1:0] WCH_IDLE = 2'd0;
  localparam [STATE_W-1:0] WCH_WAKE = 2'd1;
  localparam [STATE_W-1:0] WCH_SEND = 2'd2;
  localparam [STATE_W-1:0] WCH_ACK = 2'd3;
  localparam [WAKE_W-1:0] WAKE_SETTLE = 3'd7;
  localparam [CNT_W-1:0] X16_LANES = 5'd16;
  localparam [CNT_W-1:0] X8_LANES = 5'd8;
  localparam [CNT_W-1:0] X4_LANES = 5'd4;

  reg  [STATE_W-1:0] wch_state;
  reg  [        1:0] wch_tx_q;
  reg  [        1:0] wch_run_q;
  reg  [        1:0] wch_rx_q;
  reg  [        1:0] wch_target;
  reg  [ WAKE_W-1:0] wch_wake_cnt;
  reg  [  LANES-1:0] wch_lane_mask_q;
  reg  [  LANES-1:0] wch_power_mask;
  reg  [        1:0] wch_power_width;
  reg  [  CNT_W-1:0] wch_power_lanes;
  reg  [        1:0] wch_want;
  wire               wch_wider;
  wire               wch_rx_take;

  // Requested width, never wider than trained (a larger code is narrower)
  always @(*) begin
    wch_want = (pwr_trn_width > CD_WIDTH_X4) ? CD_WIDTH_X4 : pwr_trn_width;
    if (wch_want < wch_tx_trained) begin
      wch_want = wch_tx_trained;
    end
  end

  assign wch_wider = (wch_want < wch_tx_q);

  // Width to power from the next cycle on: the trained one outside ACTIVE,
  // the target from the start of a widening, and the narrower one only when
  // the change is done
  always @(*) begin
    wch_power_width = wch_run_q;
    if (!wch_active) begin
      wch_power_width = wch_tx_trained;
    end else begin
      case (wch_state)
        WCH_IDLE: begin
          if ((wch_want != wch_tx_q) && wch_wider) begin
            wch_power_width = wch_want;
          end
        end
        WCH_WAKE: wch_power_width = wch_target;
        WCH_ACK: begin
          if (rtx_trn_wlm_done) begin
            wch_power_width = wch_tx_q;
          end
        end
        default: wch_power_width = wch_run_q;
      endcase
    end
  end

  // Physical lanes carrying the logical lanes below that width
  always @(*) begin
    case (wch_power_width)
      CD_WIDTH_X8: wch_power_lanes = X8_LANES;
      CD_WIDTH_X4: wch_power_lanes = X4_LANES;
      default:     wch_power_lanes = X16_LANES;
    endcase
  end

  integer p;
  integer l;
  always @(*) begin
    wch_power_mask = {LANES{1'b0}};
    for (p = 0; p < LANES; p = p + 1) begin
      for (l = 0; l < DATA_LANES; l = l + 1) begin
        if ((l < wch_power_lanes) && (wch_tx_map[l*IDX_W+:IDX_W] == p[IDX_W-1:0])) begin
          wch_power_mask[p] = 1'b1;
        end
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wch_lane_mask_q <= {LANES{1'b0}};
    end else begin
      wch_lane_mask_q <= wch_power_mask;
    end
  end

  // Transmit sequence
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wch_state       <= WCH_IDLE;
      wch_tx_q        <= CD_WIDTH_X16;
      wch_run_q       <= CD_WIDTH_X16;
      wch_target      <= CD_WIDTH_X16;
      wch_wake_cnt    <= {WAKE_W{1'b0}};
    end else if (!wch_active) begin
      wch_state       <= WCH_IDLE;
      wch_tx_q        <= wch_tx_trained;
      wch_run_q       <= wch_tx_trained;
      wch_target      <= wch_tx_trained;
      wch_wake_cnt    <= {WAKE_W{1'b0}};
    end else begin
      case (wch_state)
        WCH_IDLE: begin
          if (wch_want != wch_tx_q) begin
            wch_target   <= wch_want;
            wch_wake_cnt <= {WAKE_W{1'b0}};
            if (wch_wider) begin
              wch_state <= WCH_WAKE;
            end else begin
              wch_state <= WCH_SEND;
            end
          end
        end

        // The lane request and its acknowledgement are registered in cd_pwr,
        // so we let a few cycles pass before trusting pwr_trn_lanes_up
        WCH_WAKE: begin
          if (wch_wake_cnt != WAKE_SETTLE) begin
            wch_wake_cnt <= wch_wake_cnt + 1'b1;
          end else if (pwr_trn_lanes_up) begin
            wch_run_q <= wch_target;
            wch_state <= WCH_SEND;
          end
        end

        WCH_SEND: begin
          if (pck_trn_wlm_ready) begin
            wch_tx_q  <= wch_target;
            wch_state <= WCH_ACK;
          end
        end

        default: begin
          if (rtx_trn_wlm_done) begin
            wch_run_q <= wch_tx_q;
            wch_state <= WCH_IDLE;
          end
        end
      endcase
    end
  end

  // Receive width from accepted LMs of this training
  assign wch_rx_take = wch_active & upk_trn_wlm_valid & (upk_trn_wlm_epoch == wch_epoch) &
      (upk_trn_wlm_width <= CD_WIDTH_X4) & (upk_trn_wlm_width >= wch_rx_trained);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wch_rx_q <= CD_WIDTH_X16;
    end else if (!wch_active) begin
      wch_rx_q <= wch_rx_trained;
    end else if (wch_rx_take) begin
      wch_rx_q <= upk_trn_wlm_width;
    end
  end

  // Width LM slot
  assign trn_pck_wlm_valid = wch_active & (wch_state == WCH_SEND);
  assign trn_pck_wlm_data = {
    {(CD_SLOT_W - CD_LM_EPOCH_LSB - EPOCH_W) {1'b0}},
    wch_epoch,
    {(CD_LM_EPOCH_LSB - CD_LM_WIDTH_LSB - 2) {1'b0}},
    wch_target,
    CD_LM_WIDTH,
    CD_OP_LM
  };

  assign trn_pwr_narrow = (wch_tx_q != wch_tx_trained) | (wch_state != WCH_IDLE);
  assign wch_tx_width = wch_tx_q;
  assign wch_run_width = wch_run_q;
  assign wch_rx_width = wch_rx_q;
  assign wch_lane_mask = wch_lane_mask_q;

endmodule
