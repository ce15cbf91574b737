// cd_rtx unit testbench: two units back to back through a lane channel model
// (+TEST=loop_clean, +TEST=loop_errors, +TEST=loop_events, +TEST=loop_cut, ...), the CRC
// engine alone (+TEST=crc), the receiver's NAK count (+TEST=rx_nak_once) and the
// receiver with cd_fec verdicts and the end of data mode (+TEST=rx_fec)

module tb_cd_rtx;

  import "DPI-C" function int unsigned cd_zlib_crc32(
    input bit [2047:0] data,
    input int unsigned len,
    input int unsigned start
  );

  localparam int SIDES = 2;
  localparam int DELAY = 12;
  localparam int WATCHDOG = 600000;
  localparam int DRAIN_LIMIT = 20000;
  localparam int GAP_BEATS = 6;
  localparam int PENDING_HOLD = 32;
  localparam int KIND_DATA = 1;
  localparam int KIND_CTRL = 2;

  // Channel fates
  localparam int FATE_OK = 0;
  localparam int FATE_CORRUPT = 1;
  localparam int FATE_DROP = 2;

  typedef bit [1919:0] payload_t;
  typedef bit [2047:0] flit_t;

  string test_name;
  int unsigned seed;
  bit loop_on;
  bit errors_on;
  bit events_on;
  bit cut_on;
  bit fer_on;
  bit rearm_on;
  bit ack_loss_on;
  bit directed_on;
  int fer_ppm;
  int flit_target;

  logic lclk = 1'b0;
  logic lrst_n = 1'b0;
  always #1 lclk = ~lclk;

  // DUT connections, index 0 is side A and 1 is side B
  logic pck_valid[SIDES];
  logic [511:0] pck_data[SIDES];
  logic [1:0] pck_beat[SIDES];
  wire pck_ready[SIDES];
  wire upk_valid[SIDES];
  wire [511:0] upk_data[SIDES];
  wire [1:0] upk_beat[SIDES];
  logic [39:0] crd_credits[SIDES];
  logic [4:0] crd_starved[SIDES];
  logic crd_reclaim[SIDES];
  logic crd_owed[SIDES];
  wire hdr_sent[SIDES];
  int owed_age[SIDES];
  wire hdr_valid[SIDES];
  wire [39:0] hdr_credits[SIDES];
  wire [4:0] hdr_starved[SIDES];
  wire hdr_reclaim[SIDES];
  wire tx_valid[SIDES];
  wire [511:0] tx_data[SIDES];
  logic tx_ready[SIDES];
  logic rx_valid[SIDES];
  logic [511:0] rx_data[SIDES];
  logic link_up = 1'b0;
  logic link_init = 1'b0;
  wire retrain[SIDES];
  logic tx_on[SIDES];
  wire tx_busy[SIDES];
  wire pwr_idle[SIDES];
  wire [6:0] evt[SIDES];
  logic [15:0] cfg_timeout = 16'd300;
  logic [7:0] cfg_coalesce = 8'd8;
  logic [7:0] cfg_thresh = 8'd8;

  // Width change: cd_trn and cd_pck side of the width LM, and the lane width
  logic pck_wlm[SIDES];
  logic pck_pending[SIDES];
  logic [1:0] trn_width[SIDES];
  wire [1:0] lan_width[SIDES];
  wire wlm_done[SIDES];

  cd_rtx u_a (
      .lclk              (lclk),
      .lrst_n            (lrst_n),
      .pck_rtx_valid     (pck_valid[0]),
      .pck_rtx_data      (pck_data[0]),
      .pck_rtx_beat      (pck_beat[0]),
      .pck_rtx_wlm       (pck_wlm[0]),
      .pck_rtx_pending   (pck_pending[0]),
      .rtx_pck_ready     (pck_ready[0]),
      .rtx_upk_valid     (upk_valid[0]),
      .rtx_upk_data      (upk_data[0]),
      .rtx_upk_beat      (upk_beat[0]),
      .crd_rtx_credits   (crd_credits[0]),
      .crd_rtx_starved   (crd_starved[0]),
      .crd_rtx_reclaim   (crd_reclaim[0]),
      .crd_rtx_owed      (crd_owed[0]),
      .rtx_crd_hdr_sent  (hdr_sent[0]),
      .rtx_crd_hdr_valid (hdr_valid[0]),
      .rtx_crd_credits   (hdr_credits[0]),
      .rtx_crd_starved   (hdr_starved[0]),
      .rtx_crd_reclaim   (hdr_reclaim[0]),
      .rtx_lan_valid     (tx_valid[0]),
      .rtx_lan_data      (tx_data[0]),
      .rtx_fec_sof       (),
      .rtx_lan_width     (lan_width[0]),
      .lan_rtx_ready     (tx_ready[0]),
      .lan_rtx_valid     (rx_valid[0]),
      .lan_rtx_data      (rx_data[0]),
      .lan_rtx_data_mode (1'b1),
      .fec_rtx_valid     (1'b0),
      .fec_rtx_data      ('0),
      .fec_rtx_flit      (1'b0),
      .fec_rtx_beat      (2'd0),
      .fec_rtx_end       (1'b0),
      .fec_rtx_drop      (1'b0),
      .fec_rtx_uncorr    (1'b0),
      .fec_rtx_corrected (4'd0),
      .trn_link_up       (link_up),
      .trn_link_init     (link_init),
      .trn_fec_on        (1'b0),
      .rtx_trn_retrain   (retrain[0]),
      .pwr_rtx_tx_on     (tx_on[0]),
      .trn_rtx_width     (trn_width[0]),
      .rtx_trn_wlm_done  (wlm_done[0]),
      .rtx_pwr_tx_busy   (tx_busy[0]),
      .rtx_pwr_idle      (pwr_idle[0]),
      .rtx_pwr_lm_replay (),
      .cfg_replay_timeout(cfg_timeout),
      .cfg_ack_coalesce  (cfg_coalesce),
      .cfg_retrain_thresh(cfg_thresh),
      .rtx_reg_evt       (evt[0]),
      .rtx_reg_fec_end   (),
      .rtx_reg_fec_uncorr(),
      .rtx_reg_fec_corrected()
  );

  cd_rtx u_b (
      .lclk              (lclk),
      .lrst_n            (lrst_n),
      .pck_rtx_valid     (pck_valid[1]),
      .pck_rtx_data      (pck_data[1]),
      .pck_rtx_beat      (pck_beat[1]),
      .pck_rtx_wlm       (pck_wlm[1]),
      .pck_rtx_pending   (pck_pending[1]),
      .rtx_pck_ready     (pck_ready[1]),
      .rtx_upk_valid     (upk_valid[1]),
      .rtx_upk_data      (upk_data[1]),
      .rtx_upk_beat      (upk_beat[1]),
      .crd_rtx_credits   (crd_credits[1]),
      .crd_rtx_starved   (crd_starved[1]),
      .crd_rtx_reclaim   (crd_reclaim[1]),
      .crd_rtx_owed      (crd_owed[1]),
      .rtx_crd_hdr_sent  (hdr_sent[1]),
      .rtx_crd_hdr_valid (hdr_valid[1]),
      .rtx_crd_credits   (hdr_credits[1]),
      .rtx_crd_starved   (hdr_starved[1]),
      .rtx_crd_reclaim   (hdr_reclaim[1]),
      .rtx_lan_valid     (tx_valid[1]),
      .rtx_lan_data      (tx_data[1]),
      .rtx_fec_sof       (),
      .rtx_lan_width     (lan_width[1]),
      .lan_rtx_ready     (tx_ready[1]),
      .lan_rtx_valid     (rx_valid[1]),
      .lan_rtx_data      (rx_data[1]),
      .lan_rtx_data_mode (1'b1),
      .fec_rtx_valid     (1'b0),
      .fec_rtx_data      ('0),
      .fec_rtx_flit      (1'b0),
      .fec_rtx_beat      (2'd0),
      .fec_rtx_end       (1'b0),
      .fec_rtx_drop      (1'b0),
      .fec_rtx_uncorr    (1'b0),
      .fec_rtx_corrected (4'd0),
      .trn_link_up       (link_up),
      .trn_link_init     (link_init),
      .trn_fec_on        (1'b0),
      .rtx_trn_retrain   (retrain[1]),
      .pwr_rtx_tx_on     (tx_on[1]),
      .trn_rtx_width     (trn_width[1]),
      .rtx_trn_wlm_done  (wlm_done[1]),
      .rtx_pwr_tx_busy   (tx_busy[1]),
      .rtx_pwr_idle      (pwr_idle[1]),
      .rtx_pwr_lm_replay (),
      .cfg_replay_timeout(cfg_timeout),
      .cfg_ack_coalesce  (cfg_coalesce),
      .cfg_retrain_thresh(cfg_thresh),
      .rtx_reg_evt       (evt[1]),
      .rtx_reg_fec_end   (),
      .rtx_reg_fec_uncorr(),
      .rtx_reg_fec_corrected()
  );

  tb_cd_rtx_crc u_crc_case ();
  tb_cd_rtx_nak u_nak_case ();
  tb_cd_rtx_fec u_fec_case ();

  // Scoreboard state, per direction d (data sent by side d)
  int errors;
  int cycles;
  payload_t expected_q[SIDES][$];
  payload_t sent_store[SIDES][int];
  int started[SIDES];
  int taken[SIDES];
  int delivered[SIDES];
  int delivered_total[SIDES];
  bit [63:0] header_q[SIDES][$];

  // Source state, per side
  bit src_busy[SIDES];
  bit src_lm[SIDES];
  int src_beat[SIDES];
  payload_t src_flit[SIDES];
  int src_rate[SIDES];
  int src_phase_left[SIDES];
  int src_count[SIDES];
  int src_lead[SIDES];

  // Control flit choice, per side: a control flit for owed ACKs, credits or
  // starved answers, large credit updates included, must not start while a
  // message is under way, unless a NAK answer is owed or the hold has run out.
  // A starved flag must be answered by a header within STARVED_BOUND cycles in
  // which the transmitter could start a flit.
  localparam int STARVED_BOUND = PENDING_HOLD + 16 + 8;
  bit [39:0] crd_in_hdr[SIDES];
  bit answer_owed[SIDES];
  bit answer_past[SIDES];
  int since_hdr[SIDES];
  bit held_at_adv[SIDES];
  int starved_wait[SIDES];
  int starved_wait_max;
  int cov_starved_answered;
  int cov_starved_by_data;
  int cov_ctrl_held;
  int cov_big_held;
  int cov_ctrl_checked;

  // Idle runs in front of a replay or a width switch add to the starved bound
  function automatic bit starved_paused(int s);
    if (s == 0)
      return u_a.u_tx.tx_replay_go || !u_a.u_tx.tx_width_ok || u_a.u_tx.tx_fresh ||
          u_a.u_tx.tx_nak_owed;
    return u_b.u_tx.tx_replay_go || !u_b.u_tx.tx_width_ok || u_b.u_tx.tx_fresh ||
        u_b.u_tx.tx_nak_owed;
  endfunction

  // Rows granted since the last header reach a largest message in some class
  function automatic bit crd_big(int s);
    for (int c = 0; c < 5; c++) begin
      int largest;
      largest = (c == 0) ? 1 : (c == 1) ? 19 : (c == 2) ? 17 : (c == 3) ? 19 : 5;
      if (int'(8'(crd_credits[s][8*c+:8] - crd_in_hdr[s][8*c+:8])) >= largest) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Sink state, per side (data of direction 1-s)
  int sink_beat[SIDES];
  payload_t sink_flit[SIDES];

  // Channel state, per direction
  int width[SIDES];
  int ready_phase[SIDES];
  bit dline_valid[SIDES][DELAY];
  bit [511:0] dline_data[SIDES][DELAY];
  int frame_beat[SIDES];
  int fate[SIDES];
  int fate_beat[SIDES];
  int fate_bit[SIDES];
  flit_t mon_flit[SIDES];
  int idle_run[SIDES];
  int mon_kind[SIDES];
  int last_data_seq[SIDES];
  int wire_new_seq[SIDES];
  bit seen_data[SIDES];

  // Directed faults, per direction: the next data flit corrupted with a type
  // byte left non-zero in its last beat, a false flit start on the second
  // beat after the link comes up, every flit lost
  bit corrupt_next[SIDES];
  bit keep_type[SIDES];
  bit false_next[SIDES];
  int beats_up[SIDES];
  bit lose_all[SIDES];
  int lose_first[SIDES];
  bit [7:0] ack_last[SIDES];
  int ack_wire[SIDES];
  int cov_false_start;
  int cov_false_skip;
  int cov_lose_checked;
  int replay_after_max;
  int replay_after_min = 1 << 30;

  // NAK rearm episodes: the receiving side, the stage, and whether the link
  // retrains right after the first error
  localparam int REARM_IDLE = 0;
  localparam int REARM_CORRUPT = 1;
  localparam int REARM_ERROR = 2;
  int rearm_side;
  int rearm_stage;
  int rearm_wait;
  bit rearm_retrain;
  int episode_gap = 1500;
  int episodes;

  // A lost side's replay timer counts from the last ACK progress that reached
  // it, or from its first lost flit. The slack covers judging the header, the
  // flit in progress, the idle run in front of the replay, the way to the
  // lanes and a flit of margin.
  localparam int REPLAY_SLACK = 4 + 4 + GAP_BEATS + 3 + 4;

  function automatic int lose_from(int d);
    int from;
    from = ack_wire[1-d] + DELAY;
    if (lose_first[d] > from) from = lose_first[d];
    return from;
  endfunction

  // Width change model, per direction: the flit that carries the width LM,
  // the width each flit must go out at, the lane and far receiver widths
  bit width_on;
  int epoch;
  bit chg_pend[SIDES];
  int chg_wait[SIDES];
  bit lm_next[SIDES];
  int lm_index[SIDES];
  int lm_epoch[SIDES];
  int lm_width[SIDES];
  int nf_width[SIDES];
  int flit_width[SIDES][int];
  int chan_width[SIDES];
  int rx_width[SIDES];
  bit rx_lost[SIDES];
  int rx_switch_left[SIDES];
  int dline_width[SIDES][DELAY];
  int cov_width_done;
  int cov_width_rx;
  int cov_lm_hit;
  int cov_garbage;
  int cov_width_checked;
  bit lanes_dropped[SIDES];
  int lanes_width[SIDES];
  int cov_drop_checked;

  // Power and link models
  int idle_count[SIDES];
  int wake_count[SIDES];
  int link_down_left;
  int init_left;
  bit init_cleared;
  bit storm;
  int storm_start;

  // Measurements and coverage
  int evt_count[SIDES][7];
  int full_ready[SIDES];
  int full_data[SIDES];
  int full_delivered[SIDES];
  int cov_corrupt_data;
  int cov_drop_data;
  int cov_corrupt_ctrl;
  int cov_corrupt_nak;
  int cov_drop_nak;
  int cov_wrap;
  int cov_idle_hit;
  int cov_retrain_req;
  int cov_link_init;
  int cov_standby;
  int cov_gap_checked;
  int cov_skip_checked;
  int cov_crd_checked;
  int take_cycle[SIDES][int];
  int wire_cycle[SIDES][int];
  int tx_lat_min[SIDES];
  int rx_lat_min[SIDES];

  // Lane model of the flits sent whole, per direction. The words of a beat go
  // out in the R cycles after the lanes take it, and a flit is whole when the
  // words of its last beat went out with the link up and the transmitter on.
  bit lane_pend[SIDES];
  int lane_pend_kind[SIDES];
  int lane_pend_left[SIDES];
  int whole_data[SIDES];
  int whole_nak[SIDES];
  int cut_flits[SIDES];
  int link_drops;

  // NAK flits the channel passed unharmed, per direction, and NAKs reported
  // received, per side
  int nak_passed[SIDES];
  int nak_reported[SIDES];
  bit hdr_valid_past[SIDES];

  // Payload of 15 slots with a zero slot 15, as four beats
  function automatic payload_t random_payload();
    payload_t p;
    int pattern;
    pattern = $urandom_range(0, 9);
    for (int i = 0; i < 60; i++) p[32*i+:32] = $urandom;
    if (pattern == 0) p = '0;
    if (pattern == 1) p = '1;
    if (pattern == 2) p[1919:960] = '0;
    return p;
  endfunction

  function automatic bit [511:0] payload_beat(payload_t p, int b);
    bit [2047:0] wide;
    wide = '0;
    wide[1919:0] = p;
    return wide[512*b+:512];
  endfunction

  // Flit bytes from the specification: 0..7 header, 8..123 payload bytes
  // 0..115, 124..127 CRC, 128..251 payload bytes 116..239, 252..255 CRC
  function automatic payload_t wire_payload(flit_t f);
    payload_t p;
    for (int k = 0; k < 240; k++) begin
      int w;
      w = (k < 116) ? k + 8 : k + 12;
      p[8*k+:8] = f[8*w+:8];
    end
    return p;
  endfunction

  // The second field continues the CRC of the first half
  function automatic bit [31:0] zlib_half(flit_t f, int first_byte, bit [31:0] start);
    bit [2047:0] msg;
    msg = '0;
    for (int k = 0; k < 124; k++) msg[8*k+:8] = f[8*(first_byte+k)+:8];
    return cd_zlib_crc32(msg, 124, start);
  endfunction

  function automatic int ready_period(int w);
    return (w == 0) ? 1 : (w == 1) ? 2 : 4;
  endfunction

  task automatic fail(string msg);
    $display("ERROR %s (cycle %0d)", msg, cycles);
    errors++;
  endtask

  // Forget every flit on both sides, as link initialisation does
  task automatic clear_model();
    for (int s = 0; s < SIDES; s++) begin
      expected_q[s].delete();
      sent_store[s].delete();
      take_cycle[s].delete();
      wire_cycle[s].delete();
      header_q[s].delete();
      started[s] = 0;
      taken[s] = 0;
      delivered[s] = 0;
      src_busy[s] = 1'b0;
      src_beat[s] = 0;
      src_lead[s] = 0;
      pck_valid[s]   <= 1'b0;
      pck_pending[s] <= 1'b0;
      crd_in_hdr[s] = '0;
      held_at_adv[s] = 1'b0;
      starved_wait[s] = -1;
      sink_beat[s] = 0;
      frame_beat[s] = 0;
      idle_run[s] = 0;
      seen_data[s] = 1'b0;
      wire_new_seq[s] = 0;
      ack_last[s] = 8'd255;
      ack_wire[s] = cycles;
      for (int i = 0; i < DELAY; i++) dline_valid[s][i] = 1'b0;
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "loop_clean";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    loop_on = (test_name == "loop_clean") || (test_name == "loop_errors") ||
        (test_name == "loop_fer") || (test_name == "loop_width") ||
        (test_name == "loop_width_lanes") || (test_name == "loop_events") ||
        (test_name == "loop_nak_rearm") || (test_name == "loop_ack_loss") ||
        (test_name == "loop_cut");
    rearm_on = (test_name == "loop_nak_rearm");
    ack_loss_on = (test_name == "loop_ack_loss");
    directed_on = rearm_on || ack_loss_on;
    width_on = (test_name == "loop_width") || (test_name == "loop_width_lanes");
    events_on = (test_name == "loop_events");
    cut_on = (test_name == "loop_cut");
    errors_on = (test_name == "loop_errors") || events_on || cut_on;
    fer_on = (test_name == "loop_fer");
    if (!$value$plusargs("FER_PPM=%d", fer_ppm)) fer_ppm = 1000;
    flit_target = errors_on ? 2500 : fer_on ? 8000 : width_on ? 4000 : 3000;
    if (!loop_on && test_name != "crc" && test_name != "rx_nak_once" && test_name != "rx_fec" &&
        test_name != "rx_fec_count") begin
      $display("ERROR unknown test %s", test_name);
      $display("TEST FAILED");
      $finish;
    end
    for (int s = 0; s < SIDES; s++) begin
      pck_valid[s] = 1'b0;
      pck_data[s] = '0;
      pck_beat[s] = '0;
      crd_credits[s] = '0;
      crd_starved[s] = '0;
      starved_wait[s] = -1;
      crd_reclaim[s] = 1'b0;
      crd_owed[s] = 1'b0;
      tx_on[s] = 1'b1;
      tx_ready[s] = 1'b0;
      rx_valid[s] = 1'b0;
      rx_data[s] = '0;
      // Side A starts at x16 so that every run measures the x16 figures
      width[s] = (fer_on || directed_on || s == 0) ? 0 : $urandom_range(0, 2);
      pck_wlm[s] = 1'b0;
      trn_width[s] = 2'(width[s]);
      nf_width[s] = width[s];
      chan_width[s] = width[s];
      rx_width[s] = width[s];
      rx_lost[s] = 1'b0;
      rx_switch_left[s] = 0;
      chg_pend[s] = 1'b0;
      lanes_dropped[s] = 1'b0;
      chg_wait[s] = 2000;
      lm_next[s] = 1'b0;
      lm_index[s] = -1;
      src_rate[s] = 100;
      src_phase_left[s] = 1000;
      last_data_seq[s] = 0;
      tx_lat_min[s] = 1000;
      rx_lat_min[s] = 1000;
    end
    storm_start = -1;
    clear_model();
    if (loop_on) begin
      $display("INFO %s seed %0d widths A x%0d B x%0d", test_name, seed, 16 >> width[0],
               16 >> width[1]);
      repeat (4) @(posedge lclk);
      lrst_n <= 1'b1;
      repeat (4) @(posedge lclk);
      link_up <= 1'b1;
    end
  end

  // Source: cd_pck model, holds valid from beat 0 to beat 3
  always @(posedge lclk) begin
    if (loop_on && lrst_n && !link_init) begin
      // Replay buffer frees a flit only after the far side delivered it
      if (started[0] - int'(u_a.u_tx.tx_outstanding) > delivered[0]) begin
        fail("side A freed a flit the far side has not accepted");
      end
      if (started[1] - int'(u_b.u_tx.tx_outstanding) > delivered[1]) begin
        fail("side B freed a flit the far side has not accepted");
      end

      for (int s = 0; s < SIDES; s++) begin
        if (pck_valid[s] && pck_ready[s]) begin
          if (int'(pck_beat[s]) != src_beat[s]) fail($sformatf("side %0d source beat order", s));
          if (src_beat[s] == 0) begin
            take_cycle[s][started[s]] = cycles;
            sent_store[s][started[s]] = src_flit[s];
            flit_width[s][started[s]] = nf_width[s];
            if (src_lm[s]) begin
              lm_index[s] = started[s];
              lm_epoch[s] = epoch;
              lm_width[s] = int'(trn_width[s]);
              nf_width[s] = int'(trn_width[s]);
            end
            started[s]++;
          end
          if (src_beat[s] == 3) begin
            expected_q[s].push_back(src_flit[s]);
            taken[s]++;
            src_busy[s] = 1'b0;
            src_beat[s] = 0;
          end else begin
            src_beat[s]++;
          end
        end

        src_phase_left[s]--;
        if (src_phase_left[s] <= 0 && !fer_on && !directed_on) begin
          int pick;
          pick = $urandom_range(0, 9);
          src_rate[s] = (pick < 4) ? 100 : (pick < 6) ? 50 : (pick < 8) ? 5 : 0;
          src_phase_left[s] = $urandom_range(500, 3000);
        end

        if (!src_busy[s] && src_count[s] < flit_target && link_up && $urandom_range(
                0, 99
            ) < src_rate[s]) begin
          src_flit[s] = random_payload();
          src_lm[s]   = lm_next[s];
          lm_next[s]  = 1'b0;
          src_busy[s] = 1'b1;
          src_beat[s] = 0;
          src_count[s]++;
          // Some messages take a while to fill their flit, as cd_pck's do
          // when the packer runs ahead of a source
          if (src_rate[s] < 100 && $urandom_range(0, 2) == 0) src_lead[s] = $urandom_range(1, 48);
        end
        if (src_lead[s] > 0) src_lead[s]--;
        pck_valid[s] <= src_busy[s] && src_lead[s] == 0;
        pck_pending[s] <= src_busy[s];
        pck_wlm[s] <= src_busy[s] && src_lm[s] && src_beat[s] == 0;
        pck_beat[s] <= src_beat[s][1:0];
        pck_data[s] <= payload_beat(src_flit[s], src_beat[s]);
      end
    end
  end

  // Sink: cd_upk model, four beats on consecutive cycles, in order
  always @(posedge lclk) begin
    if (loop_on && lrst_n && !link_init) begin
      for (int s = 0; s < SIDES; s++) begin
        int d;
        d = 1 - s;
        if (sink_beat[s] != 0 && !upk_valid[s]) begin
          fail($sformatf("side %0d delivery gap at beat %0d", s, sink_beat[s]));
          sink_beat[s] = 0;
        end
        if (upk_valid[s] && sink_beat[s] == 0 && width[d] == 0 && wire_cycle[d].exists(
                delivered[d]
            )) begin
          if (cycles - wire_cycle[d][delivered[d]] - DELAY - 1 < rx_lat_min[d]) begin
            rx_lat_min[d] = cycles - wire_cycle[d][delivered[d]] - DELAY - 1;
          end
        end
        if (upk_valid[s]) begin
          if (upk_beat[s] != sink_beat[s][1:0]) begin
            fail($sformatf("side %0d delivery beat %0d, expected %0d", s, upk_beat[s], sink_beat[s]
                 ));
          end
          if (sink_beat[s] == 3) begin
            if (upk_data[s][511:384] != '0) fail($sformatf("side %0d slot 15 not zero", s));
            sink_flit[s][1919:1536] = upk_data[s][383:0];
            if (expected_q[d].size() == 0) begin
              fail($sformatf("side %0d delivered a flit nobody sent", s));
            end else begin
              if (sink_flit[s] != expected_q[d][0]) begin
                fail($sformatf(
                     "side %0d flit %0d payload differs from the one sent", s, delivered[d]));
              end
              void'(expected_q[d].pop_front());
            end
            if (width_on && delivered[d] == lm_index[d] && lm_epoch[d] == epoch) begin
              rx_switch_left[d] = 3;
            end
            delivered[d]++;
            delivered_total[d]++;
            if (width[d] == 0 && src_rate[d] == 100 && src_count[d] < flit_target && !storm) begin
              full_delivered[d]++;
            end
            sink_beat[s] = 0;
          end else begin
            sink_flit[s][512*sink_beat[s]+:512] = upk_data[s];
            sink_beat[s]++;
          end
        end
      end
    end
  end

  // Credit fields: random walk, and an owed level that is raised at random and
  // for a large update and drops after the next header, as cd_crd drives it;
  // an update owed too long is an error
  always @(posedge lclk) begin
    for (int s = 0; s < SIDES; s++) begin
      if ($urandom_range(0, 63) == 0) begin
        int c;
        c = $urandom_range(0, 4);
        crd_credits[s][8*c+:8] <= crd_credits[s][8*c+:8] + 8'($urandom_range(1, 20));
      end
      if ($urandom_range(0, 255) == 0) crd_starved[s] <= 5'($urandom);
      if ($urandom_range(0, 511) == 0) crd_reclaim[s] <= !crd_reclaim[s];
      if (hdr_sent[s]) crd_owed[s] <= 1'b0;
      else if (crd_big(s) || $urandom_range(0, 199) == 0) crd_owed[s] <= 1'b1;

      if (crd_owed[s] && link_up && tx_on[s] && lrst_n && !link_init) owed_age[s]++;
      else owed_age[s] = 0;
      if (loop_on && owed_age[s] > 400) begin
        fail($sformatf("side %0d credit update owed for 400 cycles", s));
        owed_age[s] = 0;
      end
    end
  end

  // Receiver check of every good header against the flits the channel
  // passed unharmed, in order; flits the receiver skipped while resyncing
  // are passed over
  always @(posedge lclk) begin
    if (loop_on && lrst_n && !link_init) begin
      for (int s = 0; s < SIDES; s++) begin
        int d;
        bit found;
        d = 1 - s;
        if (hdr_valid[s]) begin
          found = 1'b0;
          while (header_q[d].size() > 0 && !found) begin
            bit [63:0] h;
            h = header_q[d].pop_front();
            if (h[63:24] == hdr_credits[s] && h[7:3] == hdr_starved[s] &&
                h[2] == hdr_reclaim[s]) begin
              found = 1'b1;
            end
          end
          if (!found) fail($sformatf("side %0d reported a header that was not sent", s));
          cov_crd_checked++;
        end
      end
    end
  end

  // Control flit choice. The flit starts at the lane beat before its header is
  // sampled. Answers are taken a cycle early or late to cover the unit's
  // registers.
  always @(posedge lclk) begin
    if (loop_on && lrst_n && !link_init) begin
      for (int s = 0; s < SIDES; s++) begin
        bit answer;
        bit held;
        int outstanding;
        answer = answer_owed[s] || answer_past[s] || evt[s][4];
        outstanding = (s == 0) ? int'(u_a.u_tx.tx_outstanding) : int'(u_b.u_tx.tx_outstanding);
        held = pck_pending[s] && outstanding < 32 && !answer && since_hdr[s] < PENDING_HOLD - 2;

        if (hdr_sent[s]) begin
          bit [1:0] kind;
          kind = (s == 0) ? u_a.u_tx.tx_kind_s1 : u_b.u_tx.tx_kind_s1;
          if (kind == 2'(KIND_CTRL)) begin
            cov_ctrl_checked++;
            if (held_at_adv[s])
              fail($sformatf("side %0d control flit while a message was under way", s));
          end
          crd_in_hdr[s] = crd_credits[s];
          since_hdr[s]  = 0;
        end else if (since_hdr[s] < 1000) begin
          since_hdr[s]++;
        end

        if (held && !pck_valid[s] && ((s == 0) ? u_a.u_tx.tx_owed : u_b.u_tx.tx_owed)) begin
          cov_ctrl_held++;
          if (crd_big(s)) cov_big_held++;
        end
        if (tx_ready[s]) held_at_adv[s] = held;
        answer_past[s]  = answer_owed[s];
        if (evt[s][4]) answer_owed[s] = 1'b1;
        else if (hdr_sent[s]) answer_owed[s] = 1'b0;

        // Starved answer bound, counted only while a flit could start
        if (starved_wait[s] >= 0 && hdr_sent[s]) begin
          bit [1:0] kind;
          kind = (s == 0) ? u_a.u_tx.tx_kind_s1 : u_b.u_tx.tx_kind_s1;
          cov_starved_answered++;
          if (kind == 2'(KIND_DATA)) cov_starved_by_data++;
          if (starved_wait[s] > starved_wait_max) starved_wait_max = starved_wait[s];
          starved_wait[s] = -1;
        end else if (starved_wait[s] >= 0 && link_up && tx_on[s] && !starved_paused(s)) begin
          starved_wait[s]++;
          if (starved_wait[s] > STARVED_BOUND)
            fail($sformatf("side %0d starved flag unanswered for %0d cycles", s, starved_wait[s]));
        end
        if (hdr_valid[s] && hdr_starved[s] != '0 && starved_wait[s] < 0) starved_wait[s] = 0;
      end
    end
  end

  // NAK received event: one cycle after a good header, and never more of them
  // than NAK flits that crossed the channel unharmed
  always @(posedge lclk) begin
    if (loop_on) begin
      for (int s = 0; s < SIDES; s++) begin
        if (lrst_n && evt[s][4]) begin
          nak_reported[s]++;
          if (!hdr_valid_past[s]) fail($sformatf("side %0d NAK received without a good header", s));
          if (nak_reported[s] > nak_passed[1-s]) begin
            fail($sformatf(
                 "side %0d reported %0d NAKs received, only %0d got through",
                 s,
                 nak_reported[s],
                 nak_passed[1-s]
                 ));
          end
        end
        hdr_valid_past[s] = lrst_n && hdr_valid[s];
      end
    end
  end

  // Channel: lane rhythm, monitor, corruption and delay, per direction
  always @(posedge lclk) begin
    if (loop_on) begin
      for (int d = 0; d < SIDES; d++) begin
        int r;
        bit beat_valid;
        bit [511:0] beat;
        r = 1 - d;

        // Words of the last beat of a flit
        if (lane_pend[d]) begin
          if (!lrst_n || !link_up || !tx_on[d] || link_init) begin
            lane_pend[d] = 1'b0;
            cut_flits[d]++;
          end else if (--lane_pend_left[d] == 0) begin
            lane_pend[d] = 1'b0;
            if (lane_pend_kind[d] == KIND_DATA) whole_data[d]++;
            if (lane_pend_kind[d] == 3) whole_nak[d]++;
          end
        end

        // Beat taken by the lanes in this cycle; a new width tag switches the
        // lane rhythm at that beat
        beat_valid = tx_ready[d];
        beat = tx_valid[d] ? tx_data[d] : '0;
        if (width_on && beat_valid && int'(lan_width[d]) != chan_width[d]) begin
          chan_width[d]  = int'(lan_width[d]);
          ready_phase[d] = 0;
        end

        // cd_trn powers down the lanes above the new width once the change is
        // done, so from then on no beat may need them (a larger code is narrower)
        if (width_on && beat_valid && link_up && lrst_n && lanes_dropped[d]) begin
          cov_drop_checked++;
          if (int'(lan_width[d]) < lanes_width[d]) begin
            fail($sformatf(
                 "direction %0d beat at width %0d after the change to width %0d was done",
                 d,
                 lan_width[d],
                 lanes_width[d]
                 ));
            lanes_dropped[d] = 1'b0;
          end
        end
        if (!link_up) frame_beat[d] = 0;
        if (!link_up || !lrst_n) beats_up[d] = 0;

        // A lost side must replay on its timer; a link event ends the episode
        if (lose_all[d] && (!link_up || !lrst_n)) lose_all[d] = 1'b0;
        if (lose_all[d] && cycles > lose_from(d) + int'(cfg_timeout) + REPLAY_SLACK) begin
          fail($sformatf("side %0d sent no replay %0d cycles after its last ACK progress", d,
                         int'(cfg_timeout) + REPLAY_SLACK));
          lose_all[d] = 1'b0;
        end

        if (beat_valid && link_up && lrst_n) begin
          // Throughput while the source never pauses
          if (width[d] == 0 && src_rate[d] == 100 && src_count[d] < flit_target && !storm) begin
            full_ready[d]++;
            if (tx_valid[d] && (frame_beat[d] == 0 ? beat[1:0] == 2'd1 : mon_kind[d] == 1)) begin
              full_data[d]++;
            end
          end

          if (tx_valid[d]) begin
            if (frame_beat[d] == 0) begin
              int kind;
              int corrupt_pct;
              int drop_pct;
              kind = int'(beat[1:0]);
              mon_kind[d] = kind;
              if (kind == 0) fail($sformatf("direction %0d flit with type kind 0", d));
              corrupt_pct = (kind == 1) ? 3 : (kind == 2) ? 5 : 30;
              drop_pct = (kind == 1) ? 2 : (kind == 2) ? 2 : 10;
              fate[d] = FATE_OK;
              if (fer_on && $urandom_range(0, 999999) < fer_ppm) fate[d] = FATE_CORRUPT;
              if (errors_on) begin
                int roll;
                roll = $urandom_range(0, 999);
                if (storm || roll < corrupt_pct * 10) fate[d] = FATE_CORRUPT;
                else if (roll < (corrupt_pct + drop_pct) * 10) fate[d] = FATE_DROP;
                if (kind == 1 && beat[15:8] == 8'd0 && started[d] > 256 && $urandom_range(
                        0, 1
                    ) == 0) begin
                  fate[d] = FATE_CORRUPT;
                  cov_wrap++;
                end
                if (fate[d] == FATE_CORRUPT) begin
                  if (kind == 1) cov_corrupt_data++;
                  if (kind == 2) cov_corrupt_ctrl++;
                  if (kind == 3) cov_corrupt_nak++;
                end
                if (fate[d] == FATE_DROP) begin
                  if (kind == 1) cov_drop_data++;
                  if (kind == 3) cov_drop_nak++;
                end
              end
              if (width_on) begin
                int roll;
                int g;
                roll = $urandom_range(0, 999);
                g = started[d] - 1 - ((started[d] - 1 - int'(beat[15:8])) & 255);
                if (kind == 1 && g == lm_index[d]) begin
                  if (roll < 300) fate[d] = FATE_CORRUPT;
                  else if (roll < 500) fate[d] = FATE_DROP;
                  if (fate[d] != FATE_OK) cov_lm_hit++;
                end else if (kind != 1 && chg_pend[1-d]) begin
                  if (roll < 150) fate[d] = FATE_CORRUPT;
                  else if (roll < 300) fate[d] = FATE_DROP;
                end else if (roll < 10) begin
                  fate[d] = FATE_CORRUPT;
                end
                if (kind == 1 && flit_width[d].exists(g)) begin
                  cov_width_checked++;
                  if (flit_width[d][g] != int'(lan_width[d])) begin
                    fail($sformatf(
                         "direction %0d flit %0d at width %0d, expected %0d",
                         d,
                         g,
                         lan_width[d],
                         flit_width[d][g]
                         ));
                  end
                end
              end
              fate_beat[d] = $urandom_range(0, 3);
              fate_bit[d]  = $urandom_range(0, 511);

              // Directed faults
              keep_type[d] = 1'b0;
              if (corrupt_next[d] && kind == 1) begin
                fate[d] = FATE_CORRUPT;
                fate_beat[d] = 3;
                fate_bit[d] = $urandom_range(8, 511);
                keep_type[d] = 1'b1;
                corrupt_next[d] = 1'b0;
                rearm_stage = REARM_ERROR;
                rearm_wait = 0;
              end
              if (lose_all[d]) begin
                if (kind == 1 && seen_data[d] && beat[15:8] != 8'(last_data_seq[d] + 1) &&
                    beat[15:8] != 8'(wire_new_seq[d])) begin
                  int after;
                  after = cycles - (ack_wire[1-d] + DELAY);
                  if (after < int'(cfg_timeout)) begin
                    fail($sformatf("side %0d replayed %0d cycles after its last ACK progress", d,
                                   after));
                  end
                  if (beat[15:8] != 8'(ack_last[1-d] + 1)) begin
                    fail($sformatf("side %0d replay starts at seq %0d, oldest open is %0d", d,
                                   beat[15:8], 8'(ack_last[1-d] + 1)));
                  end
                  if (after > replay_after_max) replay_after_max = after;
                  if (after < replay_after_min) replay_after_min = after;
                  cov_lose_checked++;
                  lose_all[d] = 1'b0;
                end else begin
                  fate[d] = FATE_DROP;
                  if (kind == 1 && lose_first[d] < 0) lose_first[d] = cycles;
                end
              end

              // Latency at x16 from cd_pck to the lanes, first sending only
              if (kind == 1) begin
                int g;
                g = started[d] - 1 - ((started[d] - 1 - int'(beat[15:8])) & 255);
                if (width[d] == 0 && take_cycle[d].exists(g) && !wire_cycle[d].exists(g)) begin
                  if (cycles - take_cycle[d][g] < tx_lat_min[d]) begin
                    tx_lat_min[d] = cycles - take_cycle[d][g];
                  end
                end
                wire_cycle[d][g] = cycles;
              end

              // Six idle beats before every replay. A data flit that neither
              // follows the last one nor goes out for the first time starts a
              // replay, also when an ACK has moved the replay forward.
              if (kind == 1 && seen_data[d] && beat[15:8] != 8'(last_data_seq[d] + 1) &&
                  beat[15:8] != 8'(wire_new_seq[d])) begin
                cov_gap_checked++;
                if (8'(int'(beat[15:8]) - last_data_seq[d]) < 8'd128) cov_skip_checked++;
                if (idle_run[d] < GAP_BEATS) begin
                  fail($sformatf("direction %0d replay after %0d idle beats", d, idle_run[d]));
                end
              end
            end
            mon_flit[d][512*frame_beat[d]+:512] = beat;
            idle_run[d] = 0;

            // Whole flit on the wire
            if (frame_beat[d] == 3) begin
              flit_t f;
              int kind;
              int seq;
              bit [31:0] crc_first;
              f = mon_flit[d];
              kind = int'(f[1:0]);
              seq = int'(f[15:8]);
              if (!link_init) begin
                lane_pend[d] = 1'b1;
                lane_pend_kind[d] = kind;
                lane_pend_left[d] = ready_period(width_on ? chan_width[d] : width[d]);
              end
              crc_first = zlib_half(f, 0, 0);
              if (f[1023:992] != crc_first || f[2047:2016] != zlib_half(f, 128, crc_first)) begin
                fail($sformatf("direction %0d CRC field differs from zlib", d));
              end
              if (kind == 1) begin
                int g;
                g = started[d] - 1 - ((started[d] - 1 - seq) & 255);
                if (g < 0 || !sent_store[d].exists(g)) begin
                  fail($sformatf("direction %0d data flit seq %0d never taken", d, seq));
                end else if (wire_payload(f) != sent_store[d][g]) begin
                  fail($sformatf("direction %0d flit seq %0d payload differs", d, seq));
                end
                last_data_seq[d] = seq;
                seen_data[d] = 1'b1;
                if (seq == (wire_new_seq[d] & 255)) wire_new_seq[d] = seq + 1;
              end else begin
                if (seq != 0 || wire_payload(f) != '0) begin
                  fail($sformatf("direction %0d control flit with seq or slots", d));
                end
              end
              if (fate[d] == FATE_OK) header_q[d].push_back(f[63:0]);
              if (fate[d] == FATE_OK && kind == 3) nak_passed[d]++;
              if (fate[d] == FATE_OK && f[23:16] != ack_last[d]) begin
                ack_last[d] = f[23:16];
                ack_wire[d] = cycles;
              end
            end
            frame_beat[d] = (frame_beat[d] + 1) % 4;
          end else begin
            if (frame_beat[d] != 0) begin
              fail($sformatf("direction %0d idle beat inside a flit", d));
              frame_beat[d] = 0;
            end
            if (idle_run[d] < 1000) idle_run[d]++;
          end

          // Corruption on the way
          if (tx_valid[d] && fate[d] == FATE_DROP) beat = '0;
          if (tx_valid[d] && fate[d] == FATE_CORRUPT &&
              ((frame_beat[d] + 3) % 4) == fate_beat[d]) begin
            if (keep_type[d] && beat[7:0] == 8'd0) beat[0] = 1'b1;
            else beat[fate_bit[d]] = !beat[fate_bit[d]];
          end
          if (false_next[d] && beats_up[d] == 1) begin
            if (!tx_valid[d]) begin
              beat[1] = 1'b1;
              cov_false_start++;
            end else begin
              cov_false_skip++;
            end
            false_next[d] = 1'b0;
          end
          beats_up[d]++;
          if (!tx_valid[d] && errors_on && $urandom_range(0, 1999) == 0) begin
            beat[$urandom_range(0, 7)] = 1'b1;
            cov_idle_hit++;
          end
        end

        // Delay line to the far receiver. At the wrong width the receiver sees
        // garbage; after its own switch it sees nothing until the first beat
        // at its new width, which stands for the SYNC on the lanes.
        if (width_on && dline_valid[d][DELAY-1] && link_up) begin
          int tag;
          tag = dline_width[d][DELAY-1];
          if (rx_lost[d] && tag == rx_width[d]) rx_lost[d] = 1'b0;
          if (rx_lost[d]) begin
            rx_valid[r] <= 1'b0;
          end else if (tag != rx_width[d]) begin
            rx_valid[r] <= 1'b1;
            rx_data[r]  <= {16{$urandom}};
            cov_garbage++;
          end else begin
            rx_valid[r] <= 1'b1;
            rx_data[r]  <= dline_data[d][DELAY-1];
          end
        end else begin
          rx_valid[r] <= dline_valid[d][DELAY-1] && link_up;
          rx_data[r]  <= dline_data[d][DELAY-1];
        end
        if (width_on && rx_switch_left[d] > 0) begin
          rx_switch_left[d]--;
          if (rx_switch_left[d] == 0 && rx_width[d] != lm_width[d]) begin
            rx_width[d] = lm_width[d];
            rx_lost[d]  = 1'b1;
            cov_width_rx++;
          end
        end
        for (int i = DELAY - 1; i > 0; i--) begin
          dline_valid[d][i] = dline_valid[d][i-1];
          dline_data[d][i]  = dline_data[d][i-1];
          dline_width[d][i] = dline_width[d][i-1];
        end
        dline_valid[d][0] = beat_valid && link_up;
        dline_data[d][0]  = beat;
        dline_width[d][0] = int'(lan_width[d]);
        if (!link_up) begin
          for (int i = 0; i < DELAY; i++) dline_valid[d][i] = 1'b0;
        end

        // Lane rhythm for the next cycle
        ready_phase[d] = (ready_phase[d] + 1) % ready_period(width_on ? chan_width[d] : width[d]);
        tx_ready[d] <= link_up && tx_on[d] && (ready_phase[d] == 0);

      end
    end
  end

  // Training sets both widths of a direction and cancels a pending change
  task automatic retrain_widths();
    epoch++;
    for (int d = 0; d < SIDES; d++) begin
      trn_width[d] <= 2'(width[d]);
      nf_width[d] = width[d];
      chan_width[d] = width[d];
      rx_width[d] = width[d];
      rx_lost[d] = 1'b0;
      rx_switch_left[d] = 0;
      chg_pend[d] = 1'b0;
      lm_next[d] = 1'b0;
      lanes_dropped[d] = 1'b0;
      foreach (flit_width[d][g]) flit_width[d][g] = width[d];
    end
  endtask

  // cd_trn model: asks for a new width from time to time, one change at a time
  always @(posedge lclk) begin
    if (width_on && lrst_n && !link_init) begin
      for (int s = 0; s < SIDES; s++) begin
        if (wlm_done[s]) begin
          if (!chg_pend[s]) fail($sformatf("side %0d width change done without a request", s));
          chg_pend[s] = 1'b0;
          chg_wait[s] = (test_name == "loop_width_lanes") ? $urandom_range(50, 400) :
              $urandom_range(300, 3000);
          cov_width_done++;
          lanes_dropped[s] = 1'b1;
          lanes_width[s] = int'(trn_width[s]);
        end else if (!chg_pend[s] && link_up) begin
          if (chg_wait[s] > 0) begin
            chg_wait[s]--;
          end else begin
            int w;
            w = (int'(trn_width[s]) + $urandom_range(1, 2)) % 3;
            trn_width[s] <= 2'(w);
            chg_pend[s] = 1'b1;
            lanes_dropped[s] = 1'b0;
            lm_next[s]  = 1'b1;
          end
        end
      end
    end
  end

  // Power model: STANDBY after 30 idle cycles, eight-cycle wake
  always @(posedge lclk) begin
    if (loop_on) begin
      for (int s = 0; s < SIDES; s++) begin
        if (tx_on[s]) begin
          idle_count[s] = pwr_idle[s] ? idle_count[s] + 1 : 0;
          if (idle_count[s] >= 30) begin
            tx_on[s] <= 1'b0;
            idle_count[s] = 0;
            cov_standby++;
          end
        end else begin
          if (tx_busy[s] || wake_count[s] > 0) wake_count[s]++;
          if (wake_count[s] >= 8) begin
            tx_on[s] <= 1'b1;
            wake_count[s] = 0;
          end
        end
      end
    end
  end

  // Link model: retrains on request, random link initialisation and resets
  always @(posedge lclk) begin
    if (loop_on && lrst_n) begin
      // One storm of errors half way through, long enough for a retrain
      if (errors_on && storm_start < 0 && src_count[0] >= flit_target / 2 &&
          src_count[1] >= flit_target / 2) begin
        storm_start = cycles;
      end
      storm = (storm_start >= 0) && (cycles < storm_start + 4000);
      if (init_left > 0) begin
        // Handshakes of the cycle that raised link_init still count, so the
        // model forgets its flits one cycle later
        if (link_init && !init_cleared) begin
          clear_model();
          init_cleared = 1'b1;
        end
        init_left--;
        if (init_left == 0) begin
          link_init <= 1'b0;
          link_up   <= 1'b1;
          init_cleared = 1'b0;
        end
      end else if (link_down_left > 0) begin
        link_down_left--;
        if (link_down_left == 0) link_up <= 1'b1;
      end else if (link_up) begin
        if (retrain[0] || retrain[1]) begin
          cov_retrain_req++;
          link_up <= 1'b0;
          link_down_left = $urandom_range(30, 120);
          for (int d = 0; d < SIDES; d++) width[d] = directed_on ? 0 : $urandom_range(0, 2);
          retrain_widths();
        end else if (errors_on && $urandom_range(0, 19999) == 0) begin
          link_up <= 1'b0;
          link_down_left = $urandom_range(30, 120);
        end else if (cut_on && $urandom_range(0, 799) == 0) begin
          link_drops++;
          link_up <= 1'b0;
          link_down_left = $urandom_range(30, 120);
        end else if (!fer_on && !directed_on && $urandom_range(0, 39999) == 0 &&
                     cycles < 150000) begin
          cov_link_init++;
          link_up   <= 1'b0;
          link_init <= 1'b1;
          init_left = $urandom_range(3, 30);
          for (int d = 0; d < SIDES; d++) width[d] = $urandom_range(0, 2);
          retrain_widths();
        end
      end
    end
  end

  // Power-on reset in mid-traffic, once
  initial begin
    if (test_name == "loop_clean" || test_name == "loop_errors" || test_name == "loop_width" ||
        test_name == "loop_width_lanes" || test_name == "loop_events") begin
      wait (src_count[0] >= flit_target / 3 && src_count[1] >= flit_target / 3);
      repeat ($urandom_range(0, 2000)) @(posedge lclk);
      lrst_n  <= 1'b0;
      link_up <= 1'b0;
      @(posedge lclk);
      clear_model();
      if (width_on) retrain_widths();
      repeat (3) @(posedge lclk);
      lrst_n <= 1'b1;
      repeat (5) @(posedge lclk);
      link_up <= 1'b1;
      cov_link_init++;
    end
  end

  // NAK arming, for loop_events. An accepted flit arms the receiver, so its
  // next CRC error must be answered by a NAK from its own transmitter, unless
  // the link goes down first or a NAK for a gap has gone out since. A NAK may
  // wait for a wake from STANDBY, hence the long limit.
  localparam int NAK_LIMIT = 1000;
  int nak_wait[SIDES] = '{-1, -1};
  bit nak_armed[SIDES];
  int cov_nak_checked = 0;

  always @(posedge lclk) begin
    if (events_on && loop_on) begin
      for (int s = 0; s < SIDES; s++) begin
        if (!lrst_n || !link_up) begin
          nak_wait[s] = -1;
          nak_armed[s] = 1'b0;
        end else begin
          if (nak_wait[s] >= 0 && evt[s][3]) begin
            nak_wait[s] = -1;
            cov_nak_checked++;
          end else if (nak_wait[s] >= 0) begin
            nak_wait[s]++;
            if (nak_wait[s] > NAK_LIMIT) begin
              fail($sformatf("side %0d sent no NAK for a CRC error after an accepted flit", s));
              nak_wait[s] = -1;
            end
          end
          // A NAK sent since the accept answered a gap, and the CRC errors of
          // the same error run need no NAK of their own
          if (evt[s][3]) nak_armed[s] = 1'b0;
          if (evt[s][2] && nak_armed[s]) begin
            nak_armed[s] = 1'b0;
            if (nak_wait[s] < 0) nak_wait[s] = 0;
          end
          if (evt[s][1]) nak_armed[s] = 1'b1;
        end
      end
    end
  end

  // Directed episodes, one at a time, while both sources still have flits
  always @(posedge lclk) begin
    if (directed_on && lrst_n && !link_init) begin
      // The link drops in the cycle the first error is reported, before the
      // receiver can see four idle beats. A CRC error is always followed by
      // such a run before the next accepted flit, and that run rearms the NAK
      // too, so the rearm by a retrain is the one these episodes can isolate.
      if (rearm_stage == REARM_ERROR) begin
        if (evt[rearm_side][2]) begin
          if (rearm_retrain) begin
            link_up <= 1'b0;
            link_down_left = $urandom_range(30, 120);
            false_next[1-rearm_side] = 1'b1;
          end
          rearm_stage = REARM_IDLE;
        end else if (++rearm_wait > 100) begin
          fail($sformatf("side %0d gave no CRC error for a corrupted flit", rearm_side));
          rearm_stage = REARM_IDLE;
        end
      end

      if (episode_gap > 0) begin
        episode_gap--;
      end else if (link_up && rearm_stage == REARM_IDLE && !lose_all[0] && !lose_all[1] &&
                   !false_next[0] && !false_next[1] && src_count[0] < flit_target - 200 &&
                   src_count[1] < flit_target - 200) begin
        int s;
        s = $urandom_range(0, 1);
        episodes++;
        episode_gap = $urandom_range(600, 1200);
        if (rearm_on) begin
          rearm_side = s;
          rearm_retrain = (episodes % 2) == 0;
          rearm_stage = REARM_CORRUPT;
          corrupt_next[1-s] = 1'b1;
        end else begin
          lose_all[s] = 1'b1;
          lose_first[s] = -1;
        end
      end
    end
  end

  // NAK rearm rule, for loop_nak_rearm. An accepted flit or a retrain arms the
  // receiver, and its next CRC error must be answered by a NAK at once. The
  // bound is a flit in progress, the NAK flit's way to the lanes, a wake from
  // STANDBY and a flit of margin.
  localparam int NAK_BOUND = 4 + 3 + 8 + 4;
  int rule_wait[SIDES] = '{-1, -1};
  bit rule_armed[SIDES];
  bit rule_by_retrain[SIDES];
  bit rule_wait_retrain[SIDES];
  int cov_rule_accept;
  int cov_rule_retrain;
  int nak_after_max;

  always @(posedge lclk) begin
    if (rearm_on) begin
      for (int s = 0; s < SIDES; s++) begin
        if (!lrst_n || !link_up) begin
          rule_wait[s] = -1;
          rule_armed[s] = 1'b1;
          rule_by_retrain[s] = 1'b1;
        end else begin
          if (rule_wait[s] >= 0 && evt[s][3]) begin
            if (rule_wait[s] > nak_after_max) nak_after_max = rule_wait[s];
            if (rule_wait_retrain[s]) cov_rule_retrain++;
            else cov_rule_accept++;
            rule_wait[s] = -1;
          end else if (rule_wait[s] >= 0 && ++rule_wait[s] > NAK_BOUND) begin
            string cause;
            if (rule_wait_retrain[s]) cause = "a retrain";
            else cause = "an accepted flit";
            fail($sformatf("side %0d sent no NAK within %0d cycles of a CRC error after %s", s,
                           NAK_BOUND, cause));
            rule_wait[s] = -1;
          end
          if (evt[s][2] && rule_armed[s]) begin
            rule_armed[s] = 1'b0;
            rule_wait[s] = 0;
            rule_wait_retrain[s] = rule_by_retrain[s];
          end
          if (evt[s][1]) begin
            rule_armed[s] = 1'b1;
            rule_by_retrain[s] = 1'b0;
          end
        end
      end
    end
  end

  // Events, watchdog and the end of the run
  always @(posedge lclk) begin
    if (loop_on) begin
      cycles <= cycles + 1;
      for (int s = 0; s < SIDES; s++) begin
        for (int b = 0; b < 7; b++) if (lrst_n && evt[s][b]) evt_count[s][b]++;
      end
      if (cycles > WATCHDOG) begin
        fail($sformatf(
             "watchdog, delivered A %0d B %0d of %0d",
             delivered_total[0],
             delivered_total[1],
             flit_target
             ));
        finish_loop();
      end
      if (src_count[0] >= flit_target && src_count[1] >= flit_target && !src_busy[0] &&
          !src_busy[1] && expected_q[0].size() == 0 && expected_q[1].size() == 0 &&
          pwr_idle[0] && pwr_idle[1] && link_up && !storm) begin
        finish_loop();
      end
    end
  end

  task automatic finish_loop();
    real util[SIDES];
    real goodput[SIDES];
    for (int s = 0; s < SIDES; s++) begin
      util[s] = (full_ready[s] > 0) ? 100.0 * full_data[s] / full_ready[s] : 0.0;
      goodput[s] = (full_ready[s] > 0) ? 400.0 * full_delivered[s] / full_ready[s] : 0.0;
      $display("INFO side %s: delivered %0d, data sent %0d, accepted %0d, CRC errors %0d",
               (s != 0) ? "B" : "A", delivered_total[s], evt_count[s][0], evt_count[s][1],
               evt_count[s][2]);
      $display("INFO side %s: NAKs sent %0d received %0d, replays %0d, timeouts %0d",
               (s != 0) ? "B" : "A", evt_count[s][3], evt_count[s][4], evt_count[s][5],
               evt_count[s][6]);
      $display("INFO side %s: x16 wire use with a full source %0.1f%% over %0d beats",
               (s != 0) ? "B" : "A", util[s], full_ready[s]);
      $display("INFO side %s: x16 latency, cd_pck to lanes %0d, lanes to cd_upk %0d cycles",
               (s != 0) ? "B" : "A", tx_lat_min[s], rx_lat_min[s]);
    end
    $display("INFO corrupted data %0d ctrl %0d NAK %0d wrap %0d idle %0d, dropped data %0d NAK %0d",
             cov_corrupt_data, cov_corrupt_ctrl, cov_corrupt_nak, cov_wrap, cov_idle_hit,
             cov_drop_data, cov_drop_nak);
    $display(
        "INFO retrain requests %0d, link inits %0d, standby entries %0d, replay gaps %0d (%0d skips)",
        cov_retrain_req, cov_link_init, cov_standby, cov_gap_checked, cov_skip_checked);
    $display("INFO headers checked %0d, cycles %0d", cov_crd_checked, cycles);
    $display("INFO control flits checked %0d, cycles with one held behind a message %0d",
             cov_ctrl_checked, cov_ctrl_held);
    $display("INFO cycles with a large credit update held behind a message %0d", cov_big_held);
    $display("INFO starved flags answered %0d, %0d by a data flit, longest wait %0d cycles",
             cov_starved_answered, cov_starved_by_data, starved_wait_max);

    if (delivered_total[0] < flit_target / 2 || delivered_total[1] < flit_target / 2) begin
      fail("too few flits delivered");
    end
    if (cov_crd_checked == 0 || (cov_link_init == 0 && !fer_on && !directed_on)) begin
      fail("a checked case never happened");
    end
    if (!fer_on && !directed_on &&
        (cov_ctrl_checked == 0 || cov_ctrl_held == 0 || cov_big_held == 0)) begin
      fail("no control flit was held behind a message");
    end
    if (!fer_on && !directed_on && (cov_starved_answered == 0 || cov_starved_by_data == 0)) begin
      fail("no starved flag was answered by a data flit");
    end
    if (!errors_on && !width_on && full_ready[0] == 0 && full_ready[1] == 0) begin
      fail("no x16 phase measured");
    end
    if (width_on) begin
      $display("INFO width changes done %0d, receiver switches %0d, LM flits hit %0d",
               cov_width_done, cov_width_rx, cov_lm_hit);
      $display("INFO garbage beats %0d, flit widths checked %0d, retrains %0d", cov_garbage,
               cov_width_checked, cov_retrain_req);
      $display("INFO beats checked against the lanes of a done change %0d", cov_drop_checked);
      if (cov_width_done < 4 || cov_lm_hit == 0 || cov_width_checked == 0 ||
          cov_drop_checked == 0) begin
        fail("a width case never happened");
      end
    end else if (rearm_on) begin
      $display("INFO NAK rearm episodes %0d, false starts %0d (%0d skipped)", episodes,
               cov_false_start, cov_false_skip);
      $display("INFO NAKs checked after an accepted flit %0d, after a retrain %0d, at most %0d %s",
               cov_rule_accept, cov_rule_retrain, nak_after_max, "cycles");
      if (cov_rule_accept == 0 || cov_rule_retrain == 0) fail("a NAK rearm case never happened");
    end else if (ack_loss_on) begin
      $display("INFO lost-flit episodes %0d, replays checked %0d, %0d to %0d %s", episodes,
               cov_lose_checked, replay_after_min, replay_after_max,
               "cycles after ACK progress");
      if (cov_lose_checked < 3) fail("fewer than three replays on the timer were checked");
    end else if (fer_on) begin
      // Goodput against the error-free figure of loop_clean, about 99.7 percent
      for (int s = 0; s < SIDES; s++) begin
        $display("INFO side %s: goodput at %0d flit errors per million %0.1f%%, wire use %0.1f%%",
                 (s != 0) ? "B" : "A", fer_ppm, goodput[s], util[s]);
        if (goodput[s] < 0.9 * 99.7) fail("goodput below 90% of the error-free figure");
      end
    end else if (errors_on) begin
      if (cov_corrupt_data == 0 || cov_drop_data == 0 || cov_corrupt_ctrl == 0 ||
          cov_corrupt_nak == 0 || cov_drop_nak == 0 || cov_wrap == 0 || cov_idle_hit == 0 ||
          cov_retrain_req == 0 || cov_gap_checked == 0) begin
        fail("an error case was never injected");
      end
      if (evt_count[0][6] + evt_count[1][6] == 0) fail("no replay timeout seen");
      if (cut_on) begin
        $display("INFO link drops %0d, flits cut at the lanes %0d and %0d", link_drops,
                 cut_flits[0], cut_flits[1]);
        for (int s = 0; s < SIDES; s++) begin
          $display("INFO side %s: data flits whole on the lanes %0d, events %0d; NAKs %0d, events %0d",
                   (s != 0) ? "B" : "A", whole_data[s], evt_count[s][0], whole_nak[s],
                   evt_count[s][3]);
          if (evt_count[s][0] != whole_data[s])
            fail($sformatf("side %0d data flits sent %0d, whole on the lanes %0d", s,
                           evt_count[s][0], whole_data[s]));
          if (evt_count[s][3] != whole_nak[s])
            fail($sformatf("side %0d NAKs sent %0d, whole on the lanes %0d", s, evt_count[s][3],
                           whole_nak[s]));
          if (evt_count[s][5] > evt_count[s][4] + evt_count[s][6] + cov_retrain_req + link_drops +
                                    cov_link_init + 1)
            fail($sformatf("side %0d replays %0d beyond their causes", s, evt_count[s][5]));
        end
        if (cut_flits[0] + cut_flits[1] == 0) fail("no flit was cut at the lanes");
      end
      if (events_on) begin
        $display("INFO NAKs checked after an accepted flit %0d", cov_nak_checked);
        if (evt_count[0][2] + evt_count[1][2] == 0) fail("corrupted flits but no CRC error event");
        if (cov_nak_checked == 0) fail("no NAK after an accepted flit was checked");
      end
    end else begin
      for (int s = 0; s < SIDES; s++) begin
        if (evt_count[s][2] != 0 || evt_count[s][3] != 0 || evt_count[s][4] != 0 ||
            evt_count[s][5] != 0 || evt_count[s][6] != 0) begin
          fail($sformatf("side %0d retried on a clean channel", s));
        end
        if (full_ready[s] > 1000 && util[s] < 95.0) fail("back-to-back flits below 95%");

        // Latency budget: three cycles to transmit, five for the rest of the
        // flit and the receive CRC
        if ((tx_lat_min[s] > 3 || rx_lat_min[s] > 5) && full_ready[s] > 0) begin
          fail("latency over budget");
        end
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

endmodule
