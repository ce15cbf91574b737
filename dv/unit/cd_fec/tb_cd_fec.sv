// cd_fec unit testbench against galois (+TEST=encode for the transmitter)

module tb_cd_fec;

  localparam int DRAIN = 200;
  localparam int RUN_KEPT = 4;

  // Window outcomes as fec_ref.py numbers them
  localparam int CLEAN = 0;
  localparam int CORRECTED = 1;
  localparam int UNCORRECTABLE = 2;
  localparam int ZERO_TYPE = 3;

  // Expected items
  localparam int ITEM_IDLE = 0;
  localparam int ITEM_WINDOW = 1;
  localparam int ITEM_CUT = 2;
  localparam int ITEM_SEGMENT = 3;
  localparam int ITEM_RESET = 4;

  typedef struct packed {
    bit [2:0] kind;
    bit [2:0] outcome;
    bit [3:0] corrected;
    bit fast;
    bit strict;
    bit [2047:0] received;
    bit [2047:0] fixed;
  } item_t;

  typedef struct packed {
    bit is_mode;
    bit is_fec;
    bit is_reset;
    bit mode;
    bit fec;
    bit [3:0] cycles;
    bit [511:0] data;
  } event_t;

  logic lclk = 1'b0;
  logic lrst_n = 1'b0;
  logic fec_en;
  logic in_valid = 1'b0;
  logic [511:0] in_data = '0;
  logic data_mode = 1'b0;
  wire out_valid;
  wire [511:0] out_data;
  wire out_flit;
  wire [1:0] out_beat;
  wire out_resend;
  wire out_end;
  wire out_drop;
  wire out_uncorr;
  wire [3:0] out_corrected;

  // Transmit half, driven by the encoder case
  wire tx_in_valid;
  wire tx_in_sof;
  wire [511:0] tx_in_data;
  wire tx_lan_ready;
  wire tx_rtx_ready;
  wire tx_out_valid;
  wire [511:0] tx_out_data;
  wire link_up;

  always #1 lclk = ~lclk;

  cd_fec dut (
      .lclk             (lclk),
      .lrst_n           (lrst_n),
      .cfg_fec_en       (fec_en),
      .trn_link_up      (link_up),
      .rtx_fec_valid    (tx_in_valid),
      .rtx_fec_sof      (tx_in_sof),
      .rtx_fec_data     (tx_in_data),
      .fec_rtx_ready    (tx_rtx_ready),
      .fec_lan_valid    (tx_out_valid),
      .fec_lan_data     (tx_out_data),
      .lan_fec_ready    (tx_lan_ready),
      .lan_fec_valid    (in_valid),
      .lan_fec_data     (in_data),
      .lan_fec_data_mode(data_mode),
      .fec_rtx_valid    (out_valid),
      .fec_rtx_data     (out_data),
      .fec_rtx_flit     (out_flit),
      .fec_rtx_beat     (out_beat),
      .fec_rtx_resend   (out_resend),
      .fec_rtx_end      (out_end),
      .fec_rtx_drop     (out_drop),
      .fec_rtx_uncorr   (out_uncorr),
      .fec_rtx_corrected(out_corrected)
  );

  tb_cd_fec_tx u_encode_case (
      .lclk     (lclk),
      .lrst_n   (lrst_n),
      .fec_en   (fec_en),
      .in_valid (tx_in_valid),
      .in_sof   (tx_in_sof),
      .in_data  (tx_in_data),
      .lan_ready(tx_lan_ready),
      .link_up  (link_up),
      .rtx_ready(tx_rtx_ready),
      .out_valid(tx_out_valid),
      .out_data (tx_out_data)
  );

  // The reference model sits beside this file
  function automatic string reference_script();
    string path;
    int slash;
    path = `__FILE__;
    slash = -1;
    for (int i = 0; i < path.len(); i++) if (path[i] == "/") slash = i;
    if (slash < 0) return "fec_ref.py";
    return {path.substr(0, slash), "fec_ref.py"};
  endfunction

  string test_name;
  int unsigned seed;
  int fec_plusarg;
  int gap_percent;
  bit trace;
  int errors;
  int cycles;
  event_t stimulus[$];
  item_t expected[$];

  // Inputs of the last two cycles
  bit last_valid;
  bit last_mode;
  bit [511:0] last_data;
  bit before_mode;

  // Output window being collected
  bit open;
  int open_beats;
  bit open_resend;
  bit [2047:0] open_data;
  bit verdict_due;
  bit resend_owed;
  bit on_correction_path;
  int run_out;
  int run_dropped;

  // Resets in mid-run
  int reset_left;
  int resets;
  int resets_correcting;
  int resets_in_window;
  int lost_items;

  // Results
  int windows_total;
  int windows_checked;
  int resent;
  int corrected_windows;
  int uncorrectable_windows;
  int zero_type_windows;
  int cut_windows;
  int drained_windows;
  int drain_resumed;
  int idle_beats;
  int idle_dropped;
  int symbols;
  int fec_changes;

  task automatic fail(input string text);
    $display("ERROR cycle %0d: %s", cycles, text);
    errors++;
  endtask

  task automatic read_reference(input string file_name);
    int fd;
    string line;
    string keyword;
    bit [511:0] beat;
    bit [2047:0] received;
    bit [2047:0] fixed;
    int outcome;
    int corrected;
    int flag;
    int reset_cycles;
    int reset_fec;
    item_t item;
    event_t stimulus_event;
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", file_name));
      return;
    end
    keyword = "";
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%s", keyword) != 1) continue;
      if (keyword == "end") break;
      item = '0;
      stimulus_event = '0;
      if (keyword == "rx" && $sscanf(line, "%s %h", keyword, beat) == 2) begin
        stimulus_event.data = beat;
        stimulus.push_back(stimulus_event);
      end else if (keyword == "mode" && $sscanf(line, "%s %d", keyword, flag) == 2) begin
        stimulus_event.is_mode = 1'b1;
        stimulus_event.mode = flag != 0;
        stimulus.push_back(stimulus_event);
      end else if (keyword == "fec" && $sscanf(line, "%s %d", keyword, flag) == 2) begin
        stimulus_event.is_fec = 1'b1;
        stimulus_event.mode = flag != 0;
        stimulus.push_back(stimulus_event);
      end else if (keyword == "reset" && $sscanf(
                     line, "%s %d %d %d", keyword, reset_cycles, flag, reset_fec
                 ) == 4) begin
        stimulus_event.is_reset = 1'b1;
        stimulus_event.cycles = reset_cycles[3:0];
        stimulus_event.mode = flag != 0;
        stimulus_event.fec = reset_fec != 0;
        stimulus.push_back(stimulus_event);
      end else if (keyword == "rst") begin
        item.kind = ITEM_RESET;
        expected.push_back(item);
      end else if (keyword == "idle" && $sscanf(line, "%s %h", keyword, beat) == 2) begin
        item.kind = ITEM_IDLE;
        item.received[511:0] = beat;
        expected.push_back(item);
      end else if (keyword == "cut" && $sscanf(line, "%s %d %h", keyword, flag, beat) == 3) begin
        item.kind = ITEM_CUT;
        item.strict = flag != 0;
        item.received[511:0] = beat;
        expected.push_back(item);
      end else if (keyword == "seg") begin
        item.kind = ITEM_SEGMENT;
        expected.push_back(item);
      end else if (keyword == "win" && $sscanf(
                     line, "%s %d %d %d %h %h", keyword, outcome, corrected, flag, received, fixed
                 ) == 6) begin
        item.kind = ITEM_WINDOW;
        item.outcome = outcome[2:0];
        item.corrected = corrected[3:0];
        item.fast = flag != 0;
        item.received = received;
        item.fixed = fixed;
        expected.push_back(item);
        windows_total++;
      end else begin
        fail($sformatf("bad reference line: %s", line));
      end
    end
    $fclose(fd);
    if (keyword != "end") fail("reference file ends early");
  endtask

  // Segment ends
  function automatic bit at_marker();
    return expected.size() != 0 &&
        (expected[0].kind == ITEM_CUT || expected[0].kind == ITEM_SEGMENT);
  endfunction

  // Beat 0 of the window that the reference cut next
  function automatic bit cut_next(input bit [511:0] data);
    foreach (expected[i]) begin
      if (expected[i].kind == ITEM_IDLE) continue;
      return expected[i].kind == ITEM_CUT && expected[i].received[511:0] == data;
    end
    return 1'b0;
  endfunction

  // A cut marker is passed rather than met when the design held its window on
  // the correction path, where nothing of it came out
  task automatic pass_marker();
    if (expected[0].kind == ITEM_CUT && expected[0].strict)
      fail("window on the fast path at the end of data mode was not cut");
    void'(expected.pop_front());
  endtask

  task automatic skip_idles();
    while (expected.size() != 0 && expected[0].kind == ITEM_IDLE) begin
      void'(expected.pop_front());
      run_dropped++;
    end
  endtask

  // Idle runs: beats are dropped only after four of the run have gone out. The
  // idle beats drained after the end of data mode and those of the next
  // segment reach cd_rtx as one run.
  task automatic close_run(input bit keep_cut);
    skip_idles();
    while (at_marker() && !(keep_cut && expected[0].kind == ITEM_CUT)) begin
      pass_marker();
      skip_idles();
    end
    if (run_dropped != 0 && run_out < RUN_KEPT)
      fail($sformatf("idle run cut to %0d beats, %0d dropped", run_out, run_dropped));
    idle_dropped += run_dropped;
    run_out = 0;
    run_dropped = 0;
  endtask

  task automatic idle_out();
    forever begin
      while (expected.size() != 0 && expected[0].kind == ITEM_IDLE &&
             expected[0].received[511:0] != out_data) begin
        void'(expected.pop_front());
        run_dropped++;
      end
      if (!at_marker()) break;
      pass_marker();
    end
    if (expected.size() == 0 || expected[0].kind != ITEM_IDLE) begin
      fail($sformatf("unexpected idle beat %h", out_data));
      return;
    end
    void'(expected.pop_front());
    run_out++;
    idle_beats++;
  endtask

  function automatic bit syndrome_zero(input item_t item);
    return item.outcome == CLEAN ||
        (item.outcome == ZERO_TYPE && item.corrected == 0 && item.received == item.fixed);
  endfunction

  task automatic check_flags(input bit drop, input bit uncorr, input int corrected, input string where);
    if (out_drop !== drop || out_uncorr !== uncorr || out_corrected !== corrected[3:0])
      fail($sformatf("%s: drop %b uncorr %b corrected %0d, expected %b %b %0d", where, out_drop,
                     out_uncorr, out_corrected, drop, uncorr, corrected));
  endtask

  // Verdict of the window just collected
  task automatic window_verdict();
    item_t item;
    if (expected.size() == 0 || expected[0].kind != ITEM_WINDOW) begin
      fail("verdict for a window the reference does not have");
      return;
    end
    item = expected[0];
    windows_checked++;
    if (!open_resend) begin
      if (open_data !== item.received)
        fail($sformatf("fast-path window %0d differs from the received beats", windows_checked));
      if (!fec_en || item.outcome == CLEAN) begin
        check_flags(0, 0, 0, "clean window");
        void'(expected.pop_front());
      end else if (syndrome_zero(item)) begin
        check_flags(1, 0, 0, "clean window with a zero type byte");
        zero_type_windows++;
        void'(expected.pop_front());
      end else begin
        check_flags(1, 0, 0, $sformatf("fast-path verdict of erred window (outcome %0d)",
                                       item.outcome));
        resend_owed = 1'b1;
        on_correction_path = 1'b1;
        windows_checked--;
      end
      return;
    end

    if (item.fast && !resend_owed) fail("a window with no error before it left on the correction path");
    resent++;
    if (open_data !== item.fixed)
      fail($sformatf("resent window (outcome %0d, %0d corrected) is %h, galois gives %h",
                     item.outcome, item.corrected, open_data, item.fixed));
    case (item.outcome)
      UNCORRECTABLE: begin
        check_flags(0, 1, 0, "uncorrectable window");
        uncorrectable_windows++;
      end
      ZERO_TYPE: begin
        check_flags(1, 0, item.corrected, "window with a zero type byte");
        zero_type_windows++;
      end
      default: begin
        check_flags(0, 0, item.corrected, "resent window");
        if (item.outcome == CORRECTED) corrected_windows++;
      end
    endcase
    symbols += item.corrected;
    resend_owed = 1'b0;
    void'(expected.pop_front());
  endtask

  // A window on the fast path that data mode ends before its beat 3 is cut,
  // and nothing of its segment is left to come out
  task automatic window_cut();
    if (!out_end || !out_drop || out_uncorr || out_corrected != 0)
      fail("window open at the end of data mode has no dropped verdict in the next cycle");
    if (out_valid) fail("beat out in the cycle of a cut");
    cut_windows++;
    open = 1'b0;
    verdict_due = 1'b0;
    if (expected.size() == 0 || expected[0].kind != ITEM_CUT) begin
      fail("cut of a window that the reference has whole");
      return;
    end
    void'(expected.pop_front());
    if (expected.size() == 0 || expected[0].kind != ITEM_SEGMENT) fail("no segment end after a cut");
    else void'(expected.pop_front());
  endtask

  task automatic monitor();
    // Out of data mode the correction path drains the windows that arrived whole
    if (!last_mode && before_mode && open && !verdict_due && !open_resend) begin
      window_cut();
      return;
    end
    if (!last_mode && out_valid && !out_resend) fail("fast-path beat out of data mode");
    if (!last_mode && out_end && verdict_due) drained_windows++;
    if (last_mode && !before_mode && out_valid && out_resend) drain_resumed++;

    if (out_end) begin
      if (!open || open_beats != 4 || !verdict_due) fail("verdict without a whole window before it");
      else window_verdict();
      open = 1'b0;
    end else if (verdict_due) begin
      fail("no verdict in the cycle after beat 3");
      open = 1'b0;
    end
    verdict_due = 1'b0;

    // A drain from FEC on may run into a segment with FEC off
    if (!fec_en && last_mode && !on_correction_path && (out_valid !== last_valid || out_resend))
      fail("FEC off: a beat did not leave in the next cycle");
    if (!out_valid) return;
    if (!out_resend && last_mode && (!last_valid || out_data !== last_data))
      fail("fast-path beat is not the beat of the cycle before");
    if (out_resend && !on_correction_path)
      fail("beat on the correction path with no erred window before it");
    if (!out_resend) on_correction_path = 1'b0;

    if (!out_flit) begin
      if (open) fail("idle beat inside a window");
      idle_out();
      return;
    end
    if (out_beat == 0) begin
      if (open) fail("beat 0 inside a window");
      if (resend_owed && !out_resend) fail("a dropped window was not resent");
      close_run(!out_resend && cut_next(out_data));
      open = 1'b1;
      open_beats = 0;
      open_resend = out_resend;
    end else if (!open || out_beat != open_beats || out_resend != open_resend) begin
      fail($sformatf("beat %0d (resend %b) out of order", out_beat, out_resend));
      open = 1'b0;
      return;
    end
    open_data[512*out_beat+:512] = out_data;
    open_beats++;
    verdict_due = open_beats == 4;
  endtask

  // Nothing may leave while the reset is held
  task automatic check_quiet();
    if (out_valid !== 1'b0 || out_end !== 1'b0)
      fail($sformatf("output in reset: valid %b end %b", out_valid, out_end));
  endtask

  // Beats on the inputs during a reset must never come out
  task automatic drive_noise();
    in_valid = $urandom_range(0, 1);
    for (int i = 0; i < 16; i++) in_data[32*i+:32] = $urandom;
  endtask

  // Everything the reference had before the reset is gone, and the monitor starts afresh
  task automatic start_reset(input event_t reset_event);
    resets++;
    if (on_correction_path) resets_correcting++;
    if (open || verdict_due) resets_in_window++;
    while (expected.size() != 0 && expected[0].kind != ITEM_RESET) begin
      if (expected[0].kind == ITEM_WINDOW) windows_total--;
      lost_items++;
      void'(expected.pop_front());
    end
    if (expected.size() == 0) fail("reset the reference does not have");
    else void'(expected.pop_front());
    open = 1'b0;
    verdict_due = 1'b0;
    resend_owed = 1'b0;
    on_correction_path = 1'b0;
    run_out = 0;
    run_dropped = 0;

    reset_left = reset_event.cycles;
    drive_noise();
    #0.1;
    lrst_n = 1'b0;
    data_mode = reset_event.mode;
    if (fec_en != reset_event.fec) fec_changes++;
    fec_en = reset_event.fec;
    last_mode = data_mode;
    last_valid = 1'b0;
  endtask

  task automatic drive();
    event_t next;
    before_mode = last_mode;
    while (stimulus.size() != 0 && (stimulus[0].is_mode || stimulus[0].is_fec)) begin
      if (stimulus[0].is_fec) begin
        if (data_mode) fail("reference changes FEC in data mode");
        fec_en = stimulus[0].mode;
        fec_changes++;
      end else begin
        data_mode = stimulus[0].mode;
      end
      void'(stimulus.pop_front());
    end
    if (stimulus.size() != 0 && stimulus[0].is_reset) begin
      start_reset(stimulus.pop_front());
      return;
    end
    if (stimulus.size() == 0 || $urandom_range(0, 99) < gap_percent) begin
      in_valid = 1'b0;
      for (int i = 0; i < 16; i++) in_data[32*i+:32] = $urandom;
    end else begin
      next = stimulus.pop_front();
      in_valid = 1'b1;
      in_data = next.data;
    end

    // What the design samples at the coming edge, seen at its outputs one cycle on
    last_mode = data_mode;
    last_valid = in_valid;
    last_data = in_data;
  endtask

  initial begin
    string file_name;
    string ref_dir;
    string command;
    string fec_word;
    int status;
    int drain;
    bit receive_case;
    bit reset_edge;
    bit [523:0] outputs;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("FEC=%d", fec_plusarg)) fec_plusarg = 1;
    if (!$value$plusargs("GAPS=%d", gap_percent)) gap_percent = 0;
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("REF_DIR=%s", ref_dir)) ref_dir = "build/test/fec_ref";
    receive_case = test_name == "single" || test_name == "double" || test_name == "parity_crc" ||
        test_name == "b2b" || test_name == "burst" || test_name == "idle" ||
        test_name == "mode_end" || test_name == "random" || test_name == "short_idle" ||
        test_name == "toggle" || test_name == "reset" || test_name == "drain";
    if (!receive_case && test_name != "encode") begin
      $display("ERROR unknown test %s", test_name);
      $display("TEST FAILED");
      $finish;
    end
    fec_en = fec_plusarg != 0;
    if (!receive_case) begin
      repeat (4) @(negedge lclk);
      lrst_n = 1'b1;
    end else begin
      void'($urandom(seed));

      // Received stream and window outcomes from galois
      file_name = $sformatf("%s/%s_s%0d_fec%0d.txt", ref_dir, test_name, seed, fec_en);
      fec_word = fec_en ? "on" : "off";
      command = $sformatf("mkdir -p %s && python3 %s --case %s --seed %0d --fec %s --out %s", ref_dir,
                          reference_script(), test_name, seed, fec_word, file_name);
      status = $system(command);
      if (status != 0) fail($sformatf("reference model failed with status %0d: %s", status, command));
      else read_reference(file_name);
      if (errors != 0 || windows_total == 0) begin
        if (windows_total == 0) $display("ERROR no windows in the reference");
        $display("TEST FAILED");
        $finish;
      end

      repeat (4) @(negedge lclk);
      lrst_n = 1'b1;
      drain = 0;
      while (drain < DRAIN) begin
        @(negedge lclk);
        cycles++;
        if (trace)
          $display("cycle %0d in %b%b %h out %b flit %b beat %0d resend %b end %b drop %b uncorr %b corr %0d %h",
                   cycles, last_mode, last_valid, last_data[63:0], out_valid, out_flit, out_beat,
                   out_resend, out_end, out_drop, out_uncorr, out_corrected, out_data[63:0]);
        if (lrst_n) monitor();
        else check_quiet();
        outputs = {out_valid, out_data, out_flit, out_beat, out_resend, out_end, out_drop, out_uncorr,
                   out_corrected};
        reset_edge = 1'b0;
        if (reset_left > 1) begin
          reset_left--;
          drive_noise();
        end else if (reset_left == 1) begin
          reset_left = 0;
          drive();
          #0.1;
          lrst_n = 1'b1;
          reset_edge = 1'b1;
        end else begin
          drive();
          reset_edge = !lrst_n;
        end
        #0.1;
        if (!reset_edge && {out_valid, out_data, out_flit, out_beat, out_resend, out_end, out_drop,
                            out_uncorr, out_corrected} !== outputs)
          fail("an output follows the input within the cycle");
        if (stimulus.size() == 0) drain++;
        if (errors > 20) break;
      end

      // Whatever is left may only be idle beats the design was allowed to drop
      if (open) fail("window still open at the end");
      close_run(1'b0);
      $display("%0d windows judged out of data mode, %0d drains still running when it came back",
               drained_windows, drain_resumed);
      if (test_name == "drain" && (drained_windows == 0 || drain_resumed == 0))
        fail("no window judged out of data mode, or no drain that data mode came back to");
      if (test_name == "reset") begin
        wait (u_encode_case.done);
        errors += u_encode_case.errors;
        $display("%0d resets, %0d with the correction path in use, %0d inside a window, %0d items lost",
                 resets, resets_correcting, resets_in_window, lost_items);
        if (resets == 0 || resets_correcting == 0 || resets_in_window == 0)
          fail("no reset with the correction path in use or inside a window");
      end
      if (expected.size() != 0) fail($sformatf("%0d expected items never came out", expected.size()));
      if (windows_checked != windows_total)
        fail($sformatf("%0d of %0d windows checked", windows_checked, windows_total));
      $display("%0d windows: %0d resent, %0d corrected, %0d uncorrectable, %0d zero type, %0d cut",
               windows_checked, resent, corrected_windows, uncorrectable_windows, zero_type_windows,
               cut_windows);
      $display("%0d symbols corrected, %0d idle beats out, %0d dropped, FEC %s at the start, %0d changes",
               symbols, idle_beats, idle_dropped, fec_word, fec_changes);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  end

endmodule
