// Retry transmitter. A flit sequencer picks one flit at a time (NAK, replay,
// new data from cd_pck or an ACK-only control flit) and issues its four
// payload beats into a rigid three-stage pipeline that advances only when
// cd_lan takes a beat, so every pipeline slot is exactly one wire beat. New
// payloads are written to the replay SRAM as they pass, and stage 1 builds the
// wire beat with the current header while stages 1 and 2 compute the CRC.
// Sent-flit events wait until the last beat of the flit has left cd_lan.

module cd_rtx_tx (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         pck_rtx_valid,
    input  wire [511:0] pck_rtx_data,
    input  wire [  1:0] pck_rtx_beat,
    input  wire         pck_rtx_wlm,
    input  wire         pck_rtx_pending,
    output wire         rtx_pck_ready,
    input  wire [ 39:0] crd_rtx_credits,
    input  wire [  4:0] crd_rtx_starved,
    input  wire         crd_rtx_reclaim,
    input  wire         crd_rtx_owed,
    output wire         rtx_crd_hdr_sent,
    output wire         rtx_lan_valid,
    output wire [511:0] rtx_lan_data,
    output wire         rtx_fec_sof,
    output wire [  1:0] rtx_lan_width,
    input  wire         lan_rtx_ready,
    input  wire         trn_link_up,
    input  wire         trn_link_init,
    input  wire         trn_fec_on,
    input  wire         pwr_rtx_tx_on,
    input  wire [  1:0] trn_rtx_width,
    input  wire [ 15:0] cfg_replay_timeout,
    input  wire [  7:0] cfg_ack_coalesce,
    input  wire [  7:0] cfg_retrain_thresh,
    input  wire [  7:0] rx_cum_ack,
    input  wire         rx_hdr_valid,
    input  wire [  7:0] rx_hdr_ack,
    input  wire         rx_hdr_nak,
    input  wire [  4:0] rx_hdr_starved,
    input  wire         rx_dup,
    input  wire         rx_nak_req,
    input  wire         rx_burst_end,
    input  wire         rx_flit_start,
    output wire         tx_busy,
    output wire         tx_idle,
    output reg          tx_retrain,
    output reg          tx_evt_sent,
    output reg          tx_evt_nak_sent,
    output reg          tx_evt_replay,
    output reg          tx_evt_timeout,
    output reg          tx_evt_lm_replay,
    output reg          tx_wlm_done
);

  `include "cd_flit_defs.vh"

  // Flit sources
  localparam [1:0] SRC_NEW = 2'd0;
  localparam [1:0] SRC_REPLAY = 2'd1;
  localparam [1:0] SRC_CTRL = 2'd2;

  localparam [7:0] REPLAY_WINDOW = CD_REPLAY_FLITS[7:0];
  localparam [2:0] GAP_BEATS = CD_REPLAY_GAP_BEATS[2:0];
  localparam integer LAST_BEAT_IDX = CD_FLIT_BEATS - 1;
  localparam [1:0] LAST_BEAT = LAST_BEAT_IDX[1:0];
  localparam integer HDR_W = 64;
  localparam integer CRC_W = 32;
  localparam [4:0] WIDTH_GAP_BEATS = 5'd16;
  localparam [4:0] FRESH_GAP_BEATS = 5'd6;
  localparam [7:0] PENDING_HOLD = 8'd32;
  // Slot 14 (bytes 44 to 59 of beat 3) carries the FEC parity, bits 383:256 of its payload
  localparam integer PARITY_PAY_LSB = 256;
  localparam integer PARITY_W = 128;

  // Sequence state
  reg  [            7:0] tx_next_seq;
  reg  [            7:0] tx_acked;
  wire [            7:0] tx_first_open;
  wire [            7:0] tx_outstanding;
  wire                   tx_room;
  wire [            7:0] tx_ack_gain;
  wire                   tx_ack_progress;
  wire [            7:0] tx_acked_next;

  // Sequencer
  reg                    tx_in_flit;
  reg  [            1:0] tx_beat;
  reg  [            1:0] tx_src;
  reg  [            1:0] tx_kind;
  reg  [            7:0] tx_seq;
  reg                    tx_squash;
  reg                    tx_lead;
  reg                    tx_replay_active;
  reg  [            7:0] tx_replay_ptr;
  reg                    tx_replay_gap;
  reg                    tx_replay_skip;
  reg  [            2:0] tx_gap_count;
  wire [            7:0] tx_replay_dist;
  wire [            7:0] tx_replay_seq;
  wire                   tx_replay_done;
  wire                   tx_replay_go;
  wire                   tx_replay_cut;
  wire                   tx_replay_trigger;
  wire                   tx_advance;
  wire                   tx_can_start;
  wire                   tx_start_nak;
  wire                   tx_start_replay;
  wire                   tx_start_new;
  wire                   tx_start_ctrl;
  wire                   tx_start;
  wire                   tx_new_open;
  wire                   tx_pck_take;
  wire                   tx_pck_hole;
  wire                   tx_issue;
  wire                   tx_issue_live;
  wire [            1:0] tx_issue_src;
  wire [            1:0] tx_issue_kind;
  wire [            7:0] tx_issue_seq;
  wire [            1:0] tx_issue_beat;
  wire                   tx_issue_lead;
  wire                   tx_flush;

  // Width of each flit in sequence order
  reg  [            1:0] tx_nf_width;
  reg  [            1:0] tx_wire_width;
  reg                    tx_lm_pend;
  reg  [            7:0] tx_lm_seq;
  reg  [            1:0] tx_lm_old;
  reg                    tx_fresh;
  reg  [            4:0] tx_wgap_count;
  reg                    tx_lm_settle;
  wire [            7:0] tx_lm_dist;
  wire [            7:0] tx_replay_seq_dist;
  wire [            1:0] tx_replay_width;
  wire [            1:0] tx_target_width;
  wire                   tx_width_ok;
  wire                   tx_switch;
  wire                   tx_lm_take;
  wire                   tx_lm_acked;
  wire                   tx_lm_settled;
  reg  [            1:0] tx_width_s1;
  reg  [            1:0] tx_width_s2;
  reg  [            1:0] tx_width_s3;

  // Owed flags and timers
  reg  [            7:0] tx_ack_sent;
  reg                    tx_dup_owed;
  reg                    tx_nak_owed;
  reg                    tx_answer_owed;
  reg                    tx_starved_owed;
  reg                    tx_burst_end;
  reg  [            7:0] tx_coalesce_count;
  reg  [           15:0] tx_timer;
  reg  [            7:0] tx_timeout_streak;
  wire                   tx_ack_owed;
  wire                   tx_owed;
  wire                   tx_ctrl_due;
  wire                   tx_ctrl_now;
  wire                   tx_ctrl_hold;
  wire                   tx_hdr_sent;
  wire                   tx_timeout;
  wire                   tx_timeout_retrain;

  // Pipeline stage 1: wire beat and CRC stage 1
  reg                    tx_valid_s1;
  reg  [            1:0] tx_beat_s1;
  reg  [            1:0] tx_kind_s1;
  reg  [            7:0] tx_seq_s1;
  reg                    tx_lm_replay_s1;
  reg                    tx_lead_s1;
  reg                    tx_from_ram_s1;
  reg  [  CD_BEAT_W-1:0] tx_pay_s1;
  reg  [CD_BEAT_W-1:416] tx_prev_s1;
  wire [  CD_BEAT_W-1:0] tx_cur_s1;
  wire [      HDR_W-1:0] tx_hdr_s1;
  wire [            7:0] tx_type_s1;
  wire [   PARITY_W-1:0] tx_slot14_s1;
  reg  [  CD_BEAT_W-1:0] tx_wire_s1;

  // Pipeline stage 2: CRC stage 2
  reg                    tx_valid_s2;
  reg  [            1:0] tx_beat_s2;
  reg  [            1:0] tx_kind_s2;
  reg                    tx_lm_replay_s2;
  reg                    tx_lead_s2;
  reg  [  CD_BEAT_W-1:0] tx_wire_s2;
  wire                   tx_crc_valid_s2;
  wire [      CRC_W-1:0] tx_crc_s2;

  // Output stage
  reg                    tx_valid_s3;
  reg                    tx_first_s3;
  reg                    tx_last_s3;
  reg  [            1:0] tx_kind_s3;
  reg                    tx_lm_replay_s3;
  reg                    tx_lead_s3;
  reg  [  CD_BEAT_W-1:0] tx_wire_s3;

  // Last beats of flits still inside cd_fec and cd_lan
  reg                    tx_end_l1;
  reg  [            1:0] tx_end_kind_l1;
  reg                    tx_end_lm_l1;
  reg                    tx_end_lead_l1;
  reg                    tx_end_l2;
  reg  [            1:0] tx_end_kind_l2;
  reg                    tx_end_lm_l2;
  reg                    tx_end_lead_l2;
  wire                   tx_whole;
  wire [            1:0] tx_whole_kind;
  wire                   tx_whole_lm;
  wire                   tx_whole_lead;

  // Replay buffer
  wire                   tx_ram_wr_en;
  wire [            6:0] tx_ram_wr_addr;
  wire                   tx_ram_rd_en;
  wire [            6:0] tx_ram_rd_addr;
  wire [  CD_BEAT_W-1:0] tx_ram_rd_data;

  // Window and ACK
  assign tx_first_open = tx_acked + 8'd1;
  assign tx_outstanding = tx_next_seq - tx_first_open;
  assign tx_room = tx_outstanding < REPLAY_WINDOW;
  assign tx_ack_gain = rx_hdr_ack - tx_acked;
  assign tx_ack_progress = rx_hdr_valid && (tx_ack_gain != 8'd0) && (tx_ack_gain <= tx_outstanding);
  assign tx_acked_next = tx_ack_progress ? rx_hdr_ack : tx_acked;

  // Replay pointer, never behind the oldest unacknowledged flit. An ACK that
  // overtakes the replay makes it skip forward, and the skip gets its own idle
  // run, because the far side takes any data flit that does not follow the
  // previous one as the start of a replay.
  assign tx_replay_dist = tx_replay_ptr - tx_first_open;
  assign tx_replay_seq = (tx_replay_dist > tx_outstanding) ? tx_first_open : tx_replay_ptr;
  assign tx_replay_done = (tx_replay_seq == tx_next_seq);
  assign tx_replay_go = tx_replay_active && !tx_replay_done;
  assign tx_replay_cut = tx_replay_go && (tx_replay_dist > tx_outstanding);

  // Flit choice at a flit boundary
  assign tx_advance = lan_rtx_ready;
  assign tx_flush = !trn_link_up || trn_link_init;
  assign tx_can_start = tx_advance && !tx_in_flit && trn_link_up && !trn_link_init &&
      pwr_rtx_tx_on && !tx_fresh;
  assign tx_start_nak = tx_can_start && tx_nak_owed && tx_width_ok;
  assign tx_start_replay = tx_can_start && !tx_nak_owed && tx_replay_go && tx_width_ok &&
      (!(tx_replay_gap || tx_replay_cut) || (tx_gap_count >= GAP_BEATS));
  assign tx_new_open = tx_can_start && !tx_nak_owed && !tx_replay_go && tx_room && tx_width_ok;
  assign tx_start_new = tx_new_open && pck_rtx_valid;
  assign tx_start_ctrl = tx_can_start && !tx_nak_owed && !tx_replay_go && !tx_start_new &&
      tx_ctrl_due && tx_width_ok;
  assign tx_start = tx_start_nak || tx_start_replay || tx_start_new || tx_start_ctrl;

  // cd_pck handshake, independent of pck_rtx_valid
  assign rtx_pck_ready = tx_new_open || (tx_advance && tx_in_flit && (tx_src == SRC_NEW));
  assign tx_pck_take = rtx_pck_ready && pck_rtx_valid;
  assign tx_pck_hole = tx_advance && tx_in_flit && (tx_src == SRC_NEW) && !pck_rtx_valid;

  // Beat issued into stage 1
  assign tx_issue_src = tx_start_nak || tx_start_ctrl ? SRC_CTRL :
      tx_start_replay ? SRC_REPLAY : tx_start_new ? SRC_NEW : tx_src;
  assign tx_issue_kind = tx_start_nak ? CD_KIND_NAK : tx_start_ctrl ? CD_KIND_CTRL :
      (tx_start_replay || tx_start_new) ? CD_KIND_DATA : tx_kind;
  assign tx_issue_seq = tx_start_replay ? tx_replay_seq : tx_start_new ? tx_next_seq :
      tx_start_ctrl || tx_start_nak ? 8'd0 : tx_seq;
  assign tx_issue_beat = tx_start ? 2'd0 : tx_beat;
  assign tx_issue_lead = tx_start ? (tx_start_replay && tx_replay_gap && !tx_replay_skip) : tx_lead;
  assign tx_issue = tx_start || (tx_advance && tx_in_flit && !tx_pck_hole);
  assign tx_issue_live = tx_issue && !(tx_in_flit && tx_squash) && !tx_flush;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_in_flit <= 1'b0;
      tx_beat    <= 2'd0;
      tx_src     <= SRC_NEW;
      tx_kind    <= CD_KIND_IDLE;
      tx_seq     <= 8'd0;
      tx_squash  <= 1'b0;
      tx_lead    <= 1'b0;
    end else begin
      if (tx_start) begin
        tx_in_flit <= 1'b1;
        tx_beat    <= 2'd1;
        tx_src     <= tx_issue_src;
        tx_kind    <= tx_issue_kind;
        tx_seq     <= tx_issue_seq;
        tx_squash  <= 1'b0;
        tx_lead    <= tx_issue_lead;
      end else if (tx_issue) begin
        tx_beat <= tx_beat + 2'd1;
        if (tx_beat == LAST_BEAT) begin
          tx_in_flit <= 1'b0;
        end
      end

      // A flit cut by link loss or a source hole goes out as idle beats. New
      // payloads are still taken whole, because cd_pck cannot stop, except on
      // link initialisation, after which cd_pck starts again at beat 0.
      if (tx_in_flit && (tx_flush || tx_pck_hole)) begin
        tx_squash <= 1'b1;
        if ((tx_src != SRC_NEW) || trn_link_init) begin
          tx_in_flit <= 1'b0;
        end
      end
    end
  end

  // Flit width from its place in sequence order: up to and including the
  // width LM at the old width, later flits at the new one. The wire switches
  // only after WIDTH_GAP_BEATS idle beats, and no flit follows a switch for
  // FRESH_GAP_BEATS, so the far receiver has resynchronised and hunts again.
  // Control and NAK flits wait for the switch too, because cd_lan expects
  // nothing but idle beats between the LM flit and the switch.
  assign tx_lm_dist = tx_lm_seq - tx_first_open;
  assign tx_replay_seq_dist = tx_replay_seq - tx_first_open;
  assign tx_replay_width = (tx_lm_pend && (tx_replay_seq_dist <= tx_lm_dist)) ? tx_lm_old :
      tx_nf_width;
  assign tx_target_width = tx_replay_go ? tx_replay_width : tx_nf_width;
  assign tx_width_ok = (tx_target_width == tx_wire_width);
  assign tx_switch = tx_advance && !tx_in_flit && !tx_start && trn_link_up && !trn_link_init &&
      !tx_width_ok && (tx_wgap_count >= WIDTH_GAP_BEATS);
  assign tx_lm_take = tx_start_new && pck_rtx_wlm && !tx_lm_pend && (trn_rtx_width != tx_nf_width);
  assign tx_lm_acked = tx_lm_pend &&
      ((tx_lm_seq - (tx_acked_next + 8'd1)) >= (tx_next_seq - (tx_acked_next + 8'd1)));

  // cd_trn powers down the lanes above a narrower width as soon as we report
  // the change done. An ACK of the LM can arrive while the wire is still at
  // the old width (before the switch, or in a replay that went back to the
  // LM), so we report it only once the wire and every pipeline slot have
  // switched and the fresh run after the switch is over.
  assign tx_lm_settled = tx_lm_settle && (tx_wire_width == tx_nf_width) &&
      (tx_width_s3 == tx_nf_width) && !tx_fresh;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_nf_width   <= CD_WIDTH_X16;
      tx_wire_width <= CD_WIDTH_X16;
      tx_lm_pend    <= 1'b0;
      tx_lm_seq     <= 8'd0;
      tx_lm_old     <= CD_WIDTH_X16;
      tx_fresh      <= 1'b0;
      tx_wgap_count <= 5'd0;
      tx_lm_settle  <= 1'b0;
      tx_wlm_done   <= 1'b0;
    end else if (tx_flush) begin
      tx_nf_width   <= trn_rtx_width;
      tx_wire_width <= trn_rtx_width;
      tx_lm_pend    <= 1'b0;
      tx_fresh      <= 1'b0;
      tx_wgap_count <= 5'd0;
      tx_lm_settle  <= 1'b0;
      tx_wlm_done   <= 1'b0;
    end else begin
      tx_wlm_done <= tx_lm_settled;
      if (tx_lm_acked) begin
        tx_lm_settle <= 1'b1;
      end else if (tx_lm_settled) begin
        tx_lm_settle <= 1'b0;
      end

      if (tx_lm_take) begin
        tx_lm_pend  <= 1'b1;
        tx_lm_seq   <= tx_next_seq;
        tx_lm_old   <= tx_nf_width;
        tx_nf_width <= trn_rtx_width;
      end else if (tx_lm_acked) begin
        tx_lm_pend <= 1'b0;
      end

      // Idle beats for the width switch
      if (tx_switch) begin
        tx_wire_width <= tx_target_width;
        tx_fresh      <= 1'b1;
        tx_wgap_count <= 5'd0;
      end else if (tx_advance) begin
        if (tx_issue_live) begin
          tx_wgap_count <= 5'd0;
        end else if (tx_wgap_count != 5'd31) begin
          tx_wgap_count <= tx_wgap_count + 5'd1;
        end
        if (tx_fresh && (tx_wgap_count >= FRESH_GAP_BEATS)) begin
          tx_fresh <= 1'b0;
        end
      end
    end
  end

  // Sequence numbers and replay
  assign tx_replay_trigger = (rx_hdr_valid && rx_hdr_nak) || tx_timeout || !trn_link_up ||
      tx_pck_hole;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_next_seq      <= CD_SEQ_INIT;
      tx_acked         <= CD_ACK_INIT;
      tx_replay_active <= 1'b0;
      tx_replay_ptr    <= CD_SEQ_INIT;
      tx_replay_gap    <= 1'b0;
      tx_replay_skip   <= 1'b0;
      tx_gap_count     <= 3'd0;
    end else if (trn_link_init) begin
      tx_next_seq      <= CD_SEQ_INIT;
      tx_acked         <= CD_ACK_INIT;
      tx_replay_active <= 1'b0;
      tx_replay_ptr    <= CD_SEQ_INIT;
      tx_replay_gap    <= 1'b0;
      tx_replay_skip   <= 1'b0;
      tx_gap_count     <= 3'd0;
    end else begin
      tx_acked <= tx_acked_next;
      if (tx_start_new) begin
        tx_next_seq <= tx_next_seq + 8'd1;
      end

      // Go back to the oldest open flit, the ACK applied first. A skip is
      // not a new replay, so it is kept out of the replay event.
      if (tx_replay_trigger) begin
        tx_replay_active <= 1'b1;
        tx_replay_ptr    <= tx_acked_next + 8'd1;
        tx_replay_gap    <= 1'b1;
        tx_replay_skip   <= 1'b0;
      end else if (tx_start_replay) begin
        tx_replay_ptr  <= tx_replay_seq + 8'd1;
        tx_replay_gap  <= 1'b0;
        tx_replay_skip <= 1'b0;
      end else if (tx_replay_cut) begin
        tx_replay_ptr  <= tx_first_open;
        tx_replay_gap  <= 1'b1;
        tx_replay_skip <= tx_replay_skip || !tx_replay_gap;
      end else if (tx_replay_active && tx_replay_done) begin
        tx_replay_active <= 1'b0;
        tx_replay_gap    <= 1'b0;
        tx_replay_skip   <= 1'b0;
      end

      // Idle beats since the last flit beat on the wire
      if (!trn_link_up) begin
        tx_gap_count <= 3'd0;
      end else if (tx_advance) begin
        if (tx_issue_live) begin
          tx_gap_count <= 3'd0;
        end else if (tx_gap_count != 3'd7) begin
          tx_gap_count <= tx_gap_count + 3'd1;
        end
      end
    end
  end

  // Owed ACKs, credits and NAKs
  assign tx_hdr_sent = tx_advance && !tx_flush && tx_valid_s1 && (tx_beat_s1 == 2'd0);
  assign tx_ack_owed = (rx_cum_ack != tx_ack_sent) || tx_dup_owed;
  assign tx_owed = tx_ack_owed || crd_rtx_owed || tx_answer_owed || tx_starved_owed;
  // Only the answer to a NAK starts a control flit at once. Owed ACKs, credits
  // and starved answers wait while a source has a message under way, because
  // its data flit carries them, and a saturated direction then sends no
  // control flit at all. The wait ends after PENDING_HOLD cycles, so that a
  // source that stalls inside a message cannot hold an answer past its bound.
  // With the replay buffer full no data flit can start, so none waits.
  assign tx_ctrl_now = tx_answer_owed;
  assign tx_ctrl_hold = pck_rtx_pending && tx_room && (tx_coalesce_count < PENDING_HOLD);
  assign tx_ctrl_due = tx_owed && (tx_ctrl_now || (!tx_ctrl_hold && (crd_rtx_owed ||
      tx_starved_owed || tx_burst_end || (tx_coalesce_count >= cfg_ack_coalesce))));
  assign rtx_crd_hdr_sent = tx_hdr_sent;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_ack_sent       <= CD_ACK_INIT;
      tx_dup_owed       <= 1'b0;
      tx_nak_owed       <= 1'b0;
      tx_answer_owed    <= 1'b0;
      tx_starved_owed   <= 1'b0;
      tx_burst_end      <= 1'b0;
      tx_coalesce_count <= 8'd0;
    end else if (trn_link_init) begin
      tx_ack_sent       <= CD_ACK_INIT;
      tx_dup_owed       <= 1'b0;
      tx_nak_owed       <= 1'b0;
      tx_answer_owed    <= 1'b0;
      tx_starved_owed   <= 1'b0;
      tx_burst_end      <= 1'b0;
      tx_coalesce_count <= 8'd0;
    end else begin
      if (tx_hdr_sent) begin
        tx_ack_sent <= rx_cum_ack;
      end

      if (rx_dup) begin
        tx_dup_owed <= 1'b1;
      end else if (tx_hdr_sent) begin
        tx_dup_owed <= 1'b0;
      end

      if (rx_hdr_valid && rx_hdr_nak) begin
        tx_answer_owed <= 1'b1;
      end else if (tx_hdr_sent) begin
        tx_answer_owed <= 1'b0;
      end

      if (rx_hdr_valid && (rx_hdr_starved != 5'd0)) begin
        tx_starved_owed <= 1'b1;
      end else if (tx_hdr_sent) begin
        tx_starved_owed <= 1'b0;
      end

      // A retrain drops a NAK not yet sent, and the full replay follows
      if (!trn_link_up) begin
        tx_nak_owed <= 1'b0;
      end else if (rx_nak_req) begin
        tx_nak_owed <= 1'b1;
      end else if (tx_hdr_sent && (tx_kind_s1 == CD_KIND_NAK)) begin
        tx_nak_owed <= 1'b0;
      end

      if (rx_flit_start || tx_hdr_sent) begin
        tx_burst_end <= 1'b0;
      end else if (rx_burst_end) begin
        tx_burst_end <= 1'b1;
      end

      if (tx_hdr_sent || !tx_owed) begin
        tx_coalesce_count <= 8'd0;
      end else if (tx_coalesce_count != 8'hFF) begin
        tx_coalesce_count <= tx_coalesce_count + 8'd1;
      end
    end
  end

  // Replay timer and retrain request
  assign tx_timeout = trn_link_up && (tx_outstanding != 8'd0) && !tx_ack_progress &&
      (cfg_replay_timeout != 16'd0) && (tx_timer >= cfg_replay_timeout - 16'd1);
  assign tx_timeout_retrain = tx_timeout && (cfg_retrain_thresh != 8'd0) &&
      (tx_timeout_streak >= cfg_retrain_thresh - 8'd1);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_timer          <= 16'd0;
      tx_timeout_streak <= 8'd0;
      tx_retrain        <= 1'b0;
    end else if (trn_link_init) begin
      tx_timer          <= 16'd0;
      tx_timeout_streak <= 8'd0;
      tx_retrain        <= 1'b0;
    end else begin
      tx_retrain <= tx_timeout_retrain;
      if (!trn_link_up || (tx_outstanding == 8'd0) || tx_ack_progress || tx_timeout ||
          (rx_hdr_valid && rx_hdr_nak)) begin
        tx_timer <= 16'd0;
      end else begin
        tx_timer <= tx_timer + 16'd1;
      end
      if (!trn_link_up || tx_ack_progress || tx_timeout_retrain) begin
        tx_timeout_streak <= 8'd0;
      end else if (tx_timeout) begin
        tx_timeout_streak <= tx_timeout_streak + 8'd1;
      end
    end
  end

  // Replay buffer, four rows per flit
  assign tx_ram_wr_en   = tx_pck_take;
  assign tx_ram_wr_addr = {tx_start_new ? tx_next_seq[4:0] : tx_seq[4:0], pck_rtx_beat};
  assign tx_ram_rd_en   = tx_issue && (tx_issue_src == SRC_REPLAY);
  assign tx_ram_rd_addr = {tx_issue_seq[4:0], tx_issue_beat};

  cd_ram_1r1w #(
      .DEPTH (CD_REPLAY_ROWS),
      .WIDTH (CD_BEAT_W),
      .ADDR_W(CD_REPLAY_ADDR_W)
  ) u_replay_ram (
      .clk    (lclk),
      .wr_en  (tx_ram_wr_en),
      .wr_addr(tx_ram_wr_addr),
      .wr_data(pck_rtx_data),
      .rd_en  (tx_ram_rd_en),
      .rd_addr(tx_ram_rd_addr),
      .rd_data(tx_ram_rd_data)
  );

  // Stage 1 registers
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_valid_s1 <= 1'b0;
    end else if (tx_flush) begin
      tx_valid_s1 <= 1'b0;
    end else if (tx_advance) begin
      tx_valid_s1 <= tx_issue_live;
    end
  end

  always @(posedge lclk) begin
    if (tx_advance) begin
      tx_beat_s1      <= tx_issue_beat;
      tx_kind_s1      <= tx_issue_kind;
      tx_seq_s1       <= tx_issue_seq;
      tx_lm_replay_s1 <= (tx_issue_src == SRC_REPLAY) && tx_lm_pend && (tx_issue_seq == tx_lm_seq);
      tx_lead_s1      <= tx_issue_lead;
      tx_from_ram_s1  <= (tx_issue_src == SRC_REPLAY);
      tx_pay_s1       <= (tx_issue_src == SRC_NEW) ? pck_rtx_data : {CD_BEAT_W{1'b0}};
      if (tx_valid_s1) begin
        tx_prev_s1 <= tx_cur_s1[CD_BEAT_W-1:416];
      end
    end
  end

  // Wire beat: header, payload shifted around the first CRC, CRC fields zero
  assign tx_cur_s1 = tx_from_ram_s1 ? tx_ram_rd_data : tx_pay_s1;
  assign tx_type_s1 = {crd_rtx_starved, crd_rtx_reclaim, tx_kind_s1};
  assign tx_hdr_s1 = {crd_rtx_credits, rx_cum_ack, tx_seq_s1, tx_type_s1};

  // With FEC on slot 14 goes out as zero whatever the source holds there,
  // because both CRC fields are computed over zero parity bytes
  assign tx_slot14_s1 = trn_fec_on ? {PARITY_W{1'b0}} :
      tx_cur_s1[PARITY_PAY_LSB+PARITY_W-1:PARITY_PAY_LSB];

  always @(*) begin
    case (tx_beat_s1)
      2'd0: tx_wire_s1 = {tx_cur_s1[447:0], tx_hdr_s1};
      2'd1: tx_wire_s1 = {{CRC_W{1'b0}}, tx_cur_s1[415:0], tx_prev_s1[511:448]};
      2'd2: tx_wire_s1 = {tx_cur_s1[415:0], tx_prev_s1[511:416]};
      default: tx_wire_s1 = {{CRC_W{1'b0}}, tx_slot14_s1, tx_cur_s1[255:0], tx_prev_s1[511:416]};
    endcase
  end

  cd_rtx_crc u_crc (
      .clk          (lclk),
      .rst_n        (lrst_n),
      .crc_en       (tx_advance),
      .crc_in_valid (tx_valid_s1),
      .crc_in_second(tx_beat_s1[0]),
      .crc_in_chain (tx_beat_s1[1]),
      .crc_in_data  (tx_wire_s1),
      .crc_out_valid(tx_crc_valid_s2),
      .crc_out_value(tx_crc_s2)
  );

  // Width tag of every pipeline slot
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_width_s1 <= CD_WIDTH_X16;
      tx_width_s2 <= CD_WIDTH_X16;
      tx_width_s3 <= CD_WIDTH_X16;
    end else if (tx_flush) begin
      tx_width_s1 <= trn_rtx_width;
      tx_width_s2 <= trn_rtx_width;
      tx_width_s3 <= trn_rtx_width;
    end else if (tx_advance) begin
      tx_width_s1 <= tx_wire_width;
      tx_width_s2 <= tx_width_s1;
      tx_width_s3 <= tx_width_s2;
    end
  end

  assign rtx_lan_width = tx_width_s3;

  // Stage 2 and output registers
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_valid_s2 <= 1'b0;
      tx_valid_s3 <= 1'b0;
    end else if (tx_flush) begin
      tx_valid_s2 <= 1'b0;
      tx_valid_s3 <= 1'b0;
    end else if (tx_advance) begin
      tx_valid_s2 <= tx_valid_s1;
      tx_valid_s3 <= tx_valid_s2;
    end
  end

  always @(posedge lclk) begin
    if (tx_advance) begin
      tx_beat_s2 <= tx_beat_s1;
      tx_kind_s2 <= tx_kind_s1;
      tx_lm_replay_s2 <= tx_lm_replay_s1;
      tx_lead_s2 <= tx_lead_s1;
      tx_wire_s2 <= tx_wire_s1;
      tx_first_s3 <= (tx_beat_s2 == 2'd0);
      tx_last_s3 <= (tx_beat_s2 == LAST_BEAT);
      tx_kind_s3 <= tx_kind_s2;
      tx_lm_replay_s3 <= tx_lm_replay_s2;
      tx_lead_s3 <= tx_lead_s2;
      tx_wire_s3 <= tx_crc_valid_s2 ? {tx_crc_s2, tx_wire_s2[479:0]} : tx_wire_s2;
    end
  end

  assign rtx_lan_valid = tx_valid_s3;
  assign rtx_lan_data  = tx_wire_s3;
  assign rtx_fec_sof   = tx_valid_s3 && tx_first_s3;

  // Flits on the lanes. cd_lan sends the last word of a beat in the cycle in
  // which it takes the next one, and with FEC on cd_fec holds every beat for
  // one more slot. A flit is counted once its last beat has gone out, so a
  // flit that a retrain or a stop of the transmitter cuts is never counted,
  // and its replay is counted when it goes out whole.
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_end_l1      <= 1'b0;
      tx_end_kind_l1 <= CD_KIND_IDLE;
      tx_end_lm_l1   <= 1'b0;
      tx_end_lead_l1 <= 1'b0;
      tx_end_l2      <= 1'b0;
      tx_end_kind_l2 <= CD_KIND_IDLE;
      tx_end_lm_l2   <= 1'b0;
      tx_end_lead_l2 <= 1'b0;
    end else if (tx_flush || !pwr_rtx_tx_on) begin
      tx_end_l1 <= 1'b0;
      tx_end_l2 <= 1'b0;
    end else if (tx_advance) begin
      tx_end_l1      <= tx_valid_s3 && tx_last_s3;
      tx_end_kind_l1 <= tx_kind_s3;
      tx_end_lm_l1   <= tx_lm_replay_s3;
      tx_end_lead_l1 <= tx_lead_s3;
      tx_end_l2      <= tx_end_l1;
      tx_end_kind_l2 <= tx_end_kind_l1;
      tx_end_lm_l2   <= tx_end_lm_l1;
      tx_end_lead_l2 <= tx_end_lead_l1;
    end
  end

  assign tx_whole = tx_advance && pwr_rtx_tx_on && !tx_flush && (trn_fec_on ? tx_end_l2 : tx_end_l1);
  assign tx_whole_kind = trn_fec_on ? tx_end_kind_l2 : tx_end_kind_l1;
  assign tx_whole_lm = trn_fec_on ? tx_end_lm_l2 : tx_end_lm_l1;
  assign tx_whole_lead = trn_fec_on ? tx_end_lead_l2 : tx_end_lead_l1;

  // Events
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tx_evt_sent      <= 1'b0;
      tx_evt_nak_sent  <= 1'b0;
      tx_evt_replay    <= 1'b0;
      tx_evt_timeout   <= 1'b0;
      tx_evt_lm_replay <= 1'b0;
    end else begin
      tx_evt_sent     <= tx_whole && (tx_whole_kind == CD_KIND_DATA);
      tx_evt_nak_sent <= tx_whole && (tx_whole_kind == CD_KIND_NAK);
      // A replay counts with its first flit, and a skip after an ACK is none
      tx_evt_replay   <= tx_whole && tx_whole_lead;
      tx_evt_timeout  <= tx_timeout;
      // A replay of the width LM flit, which the width policy counts as no load
      tx_evt_lm_replay <= tx_whole && tx_whole_lm;
    end
  end

  // Power hints
  assign tx_busy = pck_rtx_valid || tx_in_flit || tx_valid_s1 || tx_valid_s2 || tx_valid_s3 ||
      tx_replay_go || tx_nak_owed || tx_owed || !tx_width_ok || tx_fresh;
  assign tx_idle = !tx_busy && (tx_outstanding == 8'd0) && !tx_replay_active;

endmodule
