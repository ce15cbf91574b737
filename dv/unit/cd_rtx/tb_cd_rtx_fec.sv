// cd_rtx_rx with cd_fec verdicts, the end of data mode and the FEC counter
// outputs; idle unless +TEST=rx_fec or +TEST=rx_fec_count

module tb_cd_rtx_fec;

  import "DPI-C" function int unsigned cd_zlib_crc32(
    input bit [2047:0] data,
    input int unsigned len,
    input int unsigned start
  );

  localparam int KIND_DATA = 1;
  localparam int KIND_CTRL = 2;
  localparam int PARITY_FIRST = 236;
  localparam int PARITY_BYTES = 16;

  typedef bit [2047:0] flit_t;
  typedef bit [1919:0] payload_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_init = 1'b0;
  logic fec_on = 1'b1;
  logic data_mode = 1'b1;
  logic lan_valid = 1'b0;
  logic [511:0] lan_data = '0;
  logic fec_valid = 1'b0;
  logic [511:0] fec_data = '0;
  logic fec_flit = 1'b0;
  logic [1:0] fec_beat = 2'd0;
  logic fec_end = 1'b0;
  logic fec_drop = 1'b0;
  logic fec_uncorr = 1'b0;
  logic [3:0] fec_corrected = 4'd0;
  logic link_up = 1'b1;

  wire upk_valid;
  wire [511:0] upk_data;
  wire [1:0] upk_beat;
  wire nak_req;
  wire evt_accept;
  wire evt_crc_err;
  wire evt_fec_end;
  wire evt_fec_uncorr;
  wire [3:0] evt_fec_corrected;

  string test_name;
  bit active;
  int errors;
  int accepts;
  int crc_errors;
  int naks;
  payload_t expected_q[$];
  payload_t got;
  int fec_corrected_sum;
  int fec_uncorrected;

  always #1 clk = ~clk;

  cd_rtx_rx dut (
      .lclk              (clk),
      .lrst_n            (rst_n),
      .lan_rtx_valid     (lan_valid),
      .lan_rtx_data      (lan_data),
      .lan_rtx_data_mode (data_mode),
      .trn_fec_on        (fec_on),
      .fec_rtx_valid     (fec_valid),
      .fec_rtx_data      (fec_data),
      .fec_rtx_flit      (fec_flit),
      .fec_rtx_beat      (fec_beat),
      .fec_rtx_end       (fec_end),
      .fec_rtx_drop      (fec_drop),
      .fec_rtx_uncorr    (fec_uncorr),
      .fec_rtx_corrected (fec_corrected),
      .trn_link_up       (link_up),
      .trn_link_init     (link_init),
      .cfg_retrain_thresh(8'd8),
      .rtx_upk_valid     (upk_valid),
      .rtx_upk_data      (upk_data),
      .rtx_upk_beat      (upk_beat),
      .rtx_crd_hdr_valid (),
      .rtx_crd_credits   (),
      .rtx_crd_starved   (),
      .rtx_crd_reclaim   (),
      .rx_cum_ack        (),
      .rx_hdr_valid      (),
      .rx_hdr_ack        (),
      .rx_hdr_nak        (),
      .rx_dup            (),
      .rx_nak_req        (nak_req),
      .rx_burst_end      (),
      .rx_flit_start     (),
      .rx_retrain        (),
      .rx_evt_accept     (evt_accept),
      .rx_evt_crc_err    (evt_crc_err),
      .rx_evt_fec_end    (evt_fec_end),
      .rx_evt_fec_uncorr (evt_fec_uncorr),
      .rx_evt_fec_corrected(evt_fec_corrected)
  );

  // Counts and delivered payloads
  always @(posedge clk) begin
    if (active && rst_n) begin
      if (nak_req) naks++;
      if (evt_accept) accepts++;
      if (evt_crc_err) crc_errors++;
      // As cd_reg adds them
      if (evt_fec_end) begin
        fec_corrected_sum += evt_fec_corrected;
        if (evt_fec_uncorr) fec_uncorrected++;
      end
      if (upk_valid) begin
        got[512*upk_beat+:512] = upk_data;
        if (upk_beat == 2'd3) begin
          if (expected_q.size() == 0) begin
            $display("ERROR payload delivered with none expected");
            errors++;
          end else begin
            payload_t exp_payload;
            exp_payload = expected_q.pop_front();
            if (got != exp_payload) begin
              $display("ERROR payload differs from the flit with slot 14 zero");
              errors++;
            end
          end
        end
      end
    end
  end

  // Data flit whose CRC fields cover zero parity bytes, and whose parity
  // bytes then hold noise as cd_fec would leave them on the fast path
  function automatic flit_t make_flit(int kind, int seq, bit fec);
    flit_t f;
    bit [2047:0] half;
    bit [31:0] crc1;
    f = '0;
    if (kind == KIND_DATA) begin
      for (int i = 0; i < 64; i++) f[32*i+:32] = $urandom;
    end
    f[63:0]  = '0;
    f[7:0]   = 8'(kind);
    f[15:8]  = (kind == KIND_DATA) ? 8'(seq) : 8'd0;
    f[23:16] = 8'hFF;
    if (fec) f[8*PARITY_FIRST+:8*PARITY_BYTES] = '0;
    half = '0;
    half[991:0] = f[991:0];
    crc1 = cd_zlib_crc32(half, 124, 0);
    f[8*124+:32] = crc1;
    half[991:0] = f[8*128+:992];
    f[8*252+:32] = cd_zlib_crc32(half, 124, crc1);
    if (fec) begin
      for (int i = 0; i < PARITY_BYTES; i++) f[8*(PARITY_FIRST+i)+:8] = 8'($urandom_range(1, 255));
    end
    return f;
  endfunction

  // Slots of a flit in payload order, slot 14 zero with FEC on
  function automatic payload_t payload_of(flit_t f, bit fec);
    payload_t p;
    p = '0;
    p[8*116-1:0] = f[8*124-1:64];
    p[8*240-1:8*116] = f[8*252-1:8*128];
    if (fec) p[8*224+:8*PARITY_BYTES] = '0;
    return p;
  endfunction

  task automatic idle(int beats);
    repeat (beats) begin
      fec_valid <= fec_on;
      fec_data  <= '0;
      fec_flit  <= 1'b0;
      lan_valid <= !fec_on;
      lan_data  <= '0;
      @(posedge clk);
      fec_end    <= 1'b0;
      fec_drop   <= 1'b0;
      fec_uncorr <= 1'b0;
    end
  endtask

  // Beats first to last of a window as cd_fec presents them, with its verdict
  // in the cycle after beat 3 (or after the last beat of a cut window)
  task automatic window(flit_t f, int first, int last, bit drop, bit uncorr);
    for (int b = first; b <= last; b++) begin
      fec_valid <= 1'b1;
      fec_data  <= f[512*b+:512];
      fec_flit  <= 1'b1;
      fec_beat  <= 2'(b);
      @(posedge clk);
    end
    fec_valid  <= 1'b0;
    fec_flit   <= 1'b0;
    fec_end    <= 1'b1;
    fec_drop   <= drop || (last != 3);
    fec_uncorr <= uncorr;
    @(posedge clk);
    fec_end    <= 1'b0;
    fec_drop   <= 1'b0;
    fec_uncorr <= 1'b0;
  endtask

  task automatic lan_flit(flit_t f, int beats);
    for (int b = 0; b < beats; b++) begin
      lan_valid <= 1'b1;
      lan_data  <= f[512*b+:512];
      @(posedge clk);
    end
  endtask

  task automatic check(string name, int exp_accepts, int exp_crc, int exp_naks);
    idle(12);
    $display("INFO %s: accepted %0d, CRC errors %0d, NAKs %0d", name, accepts, crc_errors, naks);
    if (accepts != exp_accepts || crc_errors != exp_crc || naks != exp_naks) begin
      $display("ERROR %s: expected accepted %0d, CRC errors %0d, NAKs %0d", name, exp_accepts,
               exp_crc, exp_naks);
      errors++;
    end
  endtask


  // Counter case. Every cycle is one slot of stimulus, and a model of the
  // counting rule runs on the same slots: a window counts when the framer took
  // all four of its beats (link up, not stopped by our own error run) and the
  // link is still up at its verdict. Eight judged errors in a row stop the
  // framer from the next cycle until the link goes down.
  typedef struct {
    bit         valid;
    bit [511:0] data;
    bit         flit;
    bit [1:0]   beat;
    bit         verdict;
    bit         drop;
    bit         uncorr;
    bit [3:0]   corrected;
    bit         link;
  } slot_t;

  localparam int RHYTHM_GAPS[3] = '{0, 1, 3};

  bit slot_link = 1'b1;
  bit verdict_pending;
  slot_t verdict_next;
  bit model_stopped;
  bit model_discarding;
  int model_run;
  int model_zero_run;
  bit model_window_ok;
  bit model_done_ok;
  int expected_corrected;
  int expected_uncorrected;
  int expected_crc;
  int raw_corrected;
  int raw_uncorrected;

  function automatic void model_step(slot_t s);
    bit stop_next;
    if (!s.link) begin
      model_stopped = 0;
      model_discarding = 0;
      model_run = 0;
      model_zero_run = 0;
      model_window_ok = 0;
      model_done_ok = 0;
      return;
    end
    stop_next = model_stopped;

    // Verdict of the window that ended in the slot before
    if (s.verdict && model_done_ok) begin
      expected_corrected += s.corrected;
      if (s.uncorr) expected_uncorrected++;
      if (!s.drop && s.uncorr) begin
        expected_crc++;
        if (!model_discarding) begin
          model_run++;
          if (model_run == 8) begin
            stop_next = 1;
            model_run = 0;
          end
        end
        model_discarding = 1;
        model_zero_run = 0;
      end else if (!s.drop && !model_discarding) begin
        model_run = 0;
      end
    end
    if (s.verdict) model_done_ok = 0;

    // Beat
    if (s.valid) begin
      if (s.flit) begin
        model_window_ok = (s.beat == 2'd0 || model_window_ok) && !model_stopped;
        if (s.beat == 2'd3) model_done_ok = model_window_ok;
      end
      if ((s.flit && s.beat == 2'd0) || s.data[7:0] != 8'd0) begin
        model_zero_run = 0;
      end else begin
        model_zero_run++;
        if (model_zero_run >= 4) model_discarding = 0;
      end
    end
    model_stopped = stop_next;
  endfunction

  task automatic play(slot_t s);
    if (verdict_pending) begin
      s.verdict = 1'b1;
      s.drop = verdict_next.drop;
      s.uncorr = verdict_next.uncorr;
      s.corrected = verdict_next.corrected;
      verdict_pending = 0;
    end
    s.link = slot_link;
    fec_valid     <= s.valid;
    fec_data      <= s.data;
    fec_flit      <= s.flit;
    fec_beat      <= s.beat;
    fec_end       <= s.verdict;
    fec_drop      <= s.drop;
    fec_uncorr    <= s.uncorr;
    fec_corrected <= s.corrected;
    link_up       <= s.link;
    if (s.verdict) begin
      raw_corrected += s.corrected;
      if (s.uncorr) raw_uncorrected++;
    end
    model_step(s);
    @(posedge clk);
  endtask

  task automatic empty_slots(int count);
    slot_t s;
    repeat (count) begin
      s = '{default: '0};
      play(s);
    end
  endtask

  // Idle beats and windows at a rhythm of one beat every gap + 1 cycles
  task automatic idle_beats(int count, int gap);
    slot_t s;
    repeat (count) begin
      empty_slots(gap);
      s = '{default: '0};
      s.valid = 1'b1;
      play(s);
    end
  endtask

  task automatic send_window(flit_t f, int gap, bit drop, bit uncorr, int corrected);
    slot_t s;
    for (int b = 0; b < 4; b++) begin
      if (b != 0) empty_slots(gap);
      s = '{default: '0};
      s.valid = 1'b1;
      s.data = f[512*b+:512];
      s.flit = 1'b1;
      s.beat = 2'(b);
      play(s);
    end
    verdict_next = '{default: '0};
    verdict_next.drop = drop;
    verdict_next.uncorr = uncorr;
    verdict_next.corrected = 4'(corrected);
    verdict_pending = 1;
  endtask

  task automatic compare_counts(string name);
    empty_slots(12);
    $display("INFO %s: CD_FEC_CORR %0d (model %0d, every verdict %0d), CD_FEC_UNCORR %0d (model %0d, every verdict %0d), CRC errors %0d (model %0d)",
             name, fec_corrected_sum, expected_corrected, raw_corrected, fec_uncorrected,
             expected_uncorrected, raw_uncorrected, crc_errors, expected_crc);
    if (fec_corrected_sum != expected_corrected || fec_uncorrected != expected_uncorrected ||
        crc_errors != expected_crc) begin
      $display("ERROR %s: FEC counts or CRC errors differ from the model", name);
      errors++;
    end
  endtask

  task automatic count_rhythm(int gap);
    string rhythm;
    flit_t good;
    flit_t bad;
    int corrected;
    rhythm = $sformatf("x%0d", 16 / (gap + 1));
    good = make_flit(KIND_CTRL, 0, 1'b1);
    bad = make_flit(KIND_CTRL, 0, 1'b1);
    bad[8*20] = ~bad[8*20];

    // Corrected windows and a dropped idle window count
    for (int k = 0; k < 2; k++) begin
      send_window(good, gap, 1'b0, 1'b0, $urandom_range(1, 8));
      idle_beats(3, gap);
    end
    send_window('0, gap, 1'b1, 1'b0, $urandom_range(1, 8));
    idle_beats(6, gap);
    compare_counts({rhythm, " before the error run"});

    // Our own run of eight judged errors, then windows back to back after it
    for (int k = 0; k < 7; k++) begin
      send_window(bad, gap, 1'b0, 1'b1, 0);
      idle_beats(6, gap);
    end
    send_window(bad, gap, 1'b0, 1'b1, 0);
    send_window(good, gap, 1'b0, 1'b0, $urandom_range(1, 8));
    send_window(good, gap, 1'b0, 1'b0, $urandom_range(1, 8));
    send_window(bad, gap, 1'b0, 1'b1, 0);
    idle_beats(6, gap);
    send_window('0, gap, 1'b1, 1'b0, $urandom_range(1, 8));
    idle_beats(6, gap);
    compare_counts({rhythm, " after the stop"});

    // Link down while cd_fec drains a window, then up again
    slot_link = 1'b0;
    send_window(good, gap, 1'b0, 1'b0, $urandom_range(1, 8));
    send_window(bad, gap, 1'b0, 1'b1, 0);
    idle_beats(2, gap);
    slot_link = 1'b1;
    idle_beats(6, gap);
    compare_counts({rhythm, " while the link is down"});

    // The verdict in the last cycle with the link up counts, the next one not
    send_window(good, gap, 1'b0, 1'b0, $urandom_range(1, 8));
    empty_slots(1);
    slot_link = 1'b0;
    empty_slots(2);
    slot_link = 1'b1;
    idle_beats(6, gap);
    corrected = $urandom_range(1, 8);
    send_window(good, gap, 1'b0, 1'b0, corrected);
    slot_link = 1'b0;
    empty_slots(3);
    slot_link = 1'b1;
    idle_beats(6, gap);
    send_window(good, gap, 1'b0, 1'b0, $urandom_range(1, 8));
    send_window(bad, gap, 1'b0, 1'b1, 0);
    idle_beats(6, gap);
    compare_counts({rhythm, " around a link drop"});
  endtask

  task automatic count_case();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    link_init <= 1'b1;
    @(posedge clk);
    link_init <= 1'b0;
    empty_slots(8);
    foreach (RHYTHM_GAPS[i]) count_rhythm(RHYTHM_GAPS[i]);
    if (raw_corrected == expected_corrected || raw_uncorrected == expected_uncorrected) begin
      $display("ERROR the case sent no window that must be left out of the counts");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  initial begin
    flit_t f;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    active = (test_name == "rx_fec") || (test_name == "rx_fec_count");
    if (test_name == "rx_fec_count") begin
      count_case();
    end else if (active) begin
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      link_init <= 1'b1;
      idle(1);
      link_init <= 1'b0;
      idle(8);

      // A clean window with noise in the parity bytes is accepted without it
      f = make_flit(KIND_DATA, 0, 1'b1);
      expected_q.push_back(payload_of(f, 1'b1));
      window(f, 0, 3, 1'b0, 1'b0);
      check("clean window", 1, 0, 0);

      // The fast-path drop leaves no trace, and the resent window is taken
      f = make_flit(KIND_DATA, 1, 1'b1);
      f[8*70] = ~f[8*70];
      window(f, 0, 3, 1'b1, 1'b0);
      f[8*70] = ~f[8*70];
      expected_q.push_back(payload_of(f, 1'b1));
      idle(5);
      window(f, 0, 3, 1'b0, 1'b0);
      check("dropped then resent", 2, 0, 0);

      // An uncorrectable window is a CRC error even when its CRC holds
      f = make_flit(KIND_DATA, 2, 1'b1);
      window(f, 0, 3, 1'b0, 1'b1);
      idle(6);
      expected_q.push_back(payload_of(f, 1'b1));
      window(f, 0, 3, 1'b0, 1'b0);
      check("uncorrectable then replayed", 3, 1, 1);

      // Four idle beats framed by a damaged type byte, dropped as cd_fec decodes them
      window('0, 0, 3, 1'b1, 1'b0);
      idle(2);
      f = make_flit(KIND_DATA, 3, 1'b1);
      expected_q.push_back(payload_of(f, 1'b1));
      window(f, 0, 3, 1'b0, 1'b0);
      check("idle window dropped", 4, 1, 1);

      // A window cut by the end of data mode, then the next flit back to back
      f = make_flit(KIND_DATA, 4, 1'b1);
      window(f, 0, 1, 1'b1, 1'b0);
      expected_q.push_back(payload_of(f, 1'b1));
      window(f, 0, 3, 1'b0, 1'b0);
      check("cut window with FEC on", 5, 1, 1);

      // With FEC off the receiver drops its open window when data mode ends
      fec_on <= 1'b0;
      idle(4);
      f = make_flit(KIND_DATA, 5, 1'b0);
      lan_flit(f, 2);
      lan_valid <= 1'b0;
      data_mode <= 1'b0;
      @(posedge clk);
      @(posedge clk);
      data_mode <= 1'b1;
      idle(2);
      expected_q.push_back(payload_of(f, 1'b0));
      lan_flit(f, 4);
      check("cut window with FEC off", 6, 1, 1);

      if (expected_q.size() != 0) begin
        $display("ERROR %0d payloads not delivered", expected_q.size());
        errors++;
      end
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  end

endmodule
