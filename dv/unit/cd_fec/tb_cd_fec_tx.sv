// Encoder case of tb_cd_fec, idle unless +TEST=encode or +TEST=reset

module tb_cd_fec_tx (
    input logic lclk,
    input logic lrst_n,
    input logic fec_en,
    output logic in_valid,
    output logic in_sof,
    output logic [511:0] in_data,
    output logic lan_ready,
    output logic link_up,
    input logic rtx_ready,
    input logic out_valid,
    input logic [511:0] out_data
);

  localparam int FLITS = 300;
  localparam int RESET_FLITS = 150;
  localparam int DRAIN = 20;

  // Ready patterns: x16, x8, x4 and random stalls
  localparam int READY_ALWAYS = 0;
  localparam int READY_HALF = 1;
  localparam int READY_QUARTER = 2;
  localparam int READY_RANDOM = 3;

  string test_name;
  int unsigned seed;
  int errors;
  bit done;
  int flits;
  int cycles;
  int beats_checked;
  int parity_checked;
  int plain_checked;
  bit [2047:0] in_flits[$];
  bit [2047:0] out_flits[$];

  // Output model for the registered stage
  bit model_loaded;
  bit model_valid;
  bit [511:0] model_data;
  bit model_last;
  bit held_valid;
  bit [511:0] held_data;

  // Beat on the inputs and what the encoder must turn it into
  bit [511:0] expected_beat;
  bit expected_last;
  bit input_last;
  int flit_index;
  int beat_index;
  int input_flit;
  bit in_reset;
  bit reset_at_edge;
  int resets_seen;
  int flits_restarted;
  int down_left;
  int links_down;
  int stalled_drops;
  bit past_ready;
  int gap_left;
  int ready_mode;
  int ready_phase;

  task automatic fail(input string text);
    $display("ERROR cycle %0d: %s", cycles, text);
    errors++;
  endtask

  task automatic read_reference(input string file_name);
    int fd;
    string line;
    string keyword;
    bit [2047:0] flit_in;
    bit [2047:0] flit_out;
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", file_name));
      return;
    end
    keyword = "";
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%s", keyword) != 1) continue;
      if (keyword == "end") break;
      if (keyword == "tx" && $sscanf(line, "%s %h %h", keyword, flit_in, flit_out) == 3) begin
        in_flits.push_back(flit_in);
        out_flits.push_back(flit_out);
      end else begin
        fail($sformatf("bad reference line: %s", line));
      end
    end
    $fclose(fd);
    if (keyword != "end") fail("reference file ends early");
  endtask

  function automatic bit ready_now();
    case (ready_mode)
      READY_ALWAYS: return 1'b1;
      READY_HALF: return ready_phase % 2 == 0;
      READY_QUARTER: return ready_phase % 4 == 0;
      default: return $urandom_range(0, 2) != 0;
    endcase
  endfunction

  // Next input beat: a flit beat, or an idle beat with zero or random data
  task automatic next_beat();
    if (beat_index == 0 && gap_left > 0) begin
      gap_left--;
      in_valid = 1'b0;
      in_sof = 1'b0;
      for (int i = 0; i < 16; i++) in_data[32*i+:32] = $urandom_range(0, 1) ? $urandom : 0;
      expected_beat = in_data;
      expected_last = 1'b0;
      return;
    end
    if (flit_index >= in_flits.size()) begin
      in_valid = 1'b0;
      in_sof = 1'b0;
      in_data = '0;
      expected_beat = '0;
      expected_last = 1'b0;
      return;
    end
    in_valid = 1'b1;
    in_sof = beat_index == 0;
    input_flit = flit_index;
    input_last = beat_index == 3;
    in_data = in_flits[flit_index][512*beat_index+:512];
    expected_beat = fec_en ? out_flits[flit_index][512*beat_index+:512] : in_data;
    expected_last = fec_en && beat_index == 3;
    if (beat_index == 3) begin
      beat_index = 0;
      flit_index++;
      gap_left = $urandom_range(0, 9) < 3 ? 0 : $urandom_range(1, 3);
      if (flit_index % 40 == 0) ready_mode = (ready_mode + 1) % 4;
    end else begin
      beat_index++;
    end
  endtask

  initial begin
    string file_name;
    string ref_dir;
    string command;
    int status;

    in_valid = 1'b0;
    in_sof = 1'b0;
    in_data = '0;
    lan_ready = 1'b1;
    link_up = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (test_name == "encode" || test_name == "reset") begin
      flits = test_name == "reset" ? RESET_FLITS : FLITS;
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      if (!$value$plusargs("REF_DIR=%s", ref_dir)) ref_dir = "build/test/fec_ref";
      void'($urandom(seed));

      // Reference flits and parity from galois
      file_name = $sformatf("%s/encode_s%0d_f%0d.txt", ref_dir, seed, flits);
      command = $sformatf("mkdir -p %s && python3 %s --case encode --seed %0d --flits %0d --out %s",
                          ref_dir, tb_cd_fec.reference_script(), seed, flits, file_name);
      status = $system(command);
      if (status != 0) fail($sformatf("reference model failed with status %0d: %s", status, command));
      else read_reference(file_name);
      if (errors != 0) begin
        $display("TEST FAILED");
        $finish;
      end

      @(negedge lclk iff lrst_n);
      ready_mode = READY_ALWAYS;
      gap_left = 2;
      next_beat();
      lan_ready = 1'b1;

      while (flit_index < in_flits.size() || beat_index != 0 || cycles < DRAIN || in_valid ||
             model_valid) begin
        @(negedge lclk);
        cycles++;
        reset_at_edge = lrst_n;

        // In reset the flit on the inputs starts again from beat 0 and the register is empty.
        // The restarted beat is held until the reset ends, to keep the hold rule of the checker.
        if (!lrst_n) begin
          if (!in_reset) begin
            in_reset = 1'b1;
            resets_seen++;
            if (in_valid && beat_index != 1) flits_restarted++;
            if (in_valid) begin
              flit_index = input_flit;
              beat_index = 0;
            end
            model_loaded = 1'b0;
            model_valid = 1'b0;
            down_left = 0;
            link_up = 1'b1;
            next_beat();
          end
          if (fec_en && out_valid !== 1'b0) fail("fec_lan_valid high in reset");
          ready_phase++;
          lan_ready = ready_now();
          continue;
        end
        in_reset = 1'b0;

        // Link down: the register was emptied at the last edge
        if (down_left > 0) begin
          if (fec_en && out_valid !== 1'b0) fail("fec_lan_valid high while the link is down");
          if (!fec_en && (out_valid !== in_valid || out_data !== in_data))
            fail("FEC off: the output is not the input of the same cycle");
          model_loaded = 1'b0;
          model_valid = 1'b0;
          down_left--;
          if (down_left == 0) begin
            link_up = 1'b1;
            next_beat();
          end
          ready_phase++;
          lan_ready = ready_now();
          continue;
        end

        // Registered stage with FEC on, a wire with FEC off
        if (rtx_ready !== lan_ready) fail("fec_rtx_ready differs from lan_fec_ready");
        if (fec_en) begin
          if (lan_ready) begin
            model_loaded = 1'b1;
            model_valid = in_valid;
            model_data = expected_beat;
            model_last = expected_last;
          end
          if (out_valid !== (model_loaded && model_valid)) begin
            fail($sformatf("fec_lan_valid %b, expected %b", out_valid, model_loaded && model_valid));
          end else if (model_loaded && out_data !== model_data) begin
            fail($sformatf("%s beat near flit %0d: fec_lan_data %h, expected %h",
                           model_last ? "parity" : "data", flit_index, out_data, model_data));
          end else if (model_loaded && lan_ready) begin
            beats_checked++;
            if (model_last) parity_checked++;
          end
        end else begin
          if (out_valid !== in_valid || out_data !== in_data) begin
            fail("FEC off: the output is not the input of the same cycle");
          end else if (lan_ready) begin
            beats_checked++;
            if (in_valid && input_last) plain_checked++;
          end
        end

        // Inputs hold while the stage stalls
        held_valid = out_valid;
        held_data = out_data;
        past_ready = lan_ready;
        if (lan_ready) next_beat();
        ready_phase++;
        lan_ready = ready_now();

        // Link drop. cd_rtx is flushed, so the flit on the inputs starts again from beat 0 later.
        if (test_name == "reset" && flit_index < in_flits.size() && $urandom_range(0, 39) == 0) begin
          links_down++;
          if (!past_ready && fec_en && model_loaded && model_valid) stalled_drops++;
          if (in_valid && beat_index != 1) flits_restarted++;
          if (in_valid) begin
            flit_index = input_flit;
            beat_index = 0;
          end
          in_valid = 1'b0;
          in_sof = 1'b0;
          for (int i = 0; i < 16; i++) in_data[32*i+:32] = $urandom;
          link_up = 1'b0;
          down_left = $urandom_range(2, 6);
        end

        // A new input shows at once with FEC off and only after the edge with FEC on
        #0.2;
        if (lrst_n !== reset_at_edge) continue;
        if (fec_en && (out_valid !== held_valid || out_data !== held_data))
          fail("FEC on: the output follows the input within the cycle");
        if (!fec_en && (out_valid !== in_valid || out_data !== in_data))
          fail("FEC off: the output is not the input of the same cycle");
        if (cycles > 100 * flits * 4) begin
          fail("watchdog");
          break;
        end
      end

      if (fec_en && plain_checked == 0 && parity_checked != in_flits.size())
        fail($sformatf("%0d flits with parity checked, %0d sent", parity_checked, in_flits.size()));
      if (parity_checked + plain_checked != in_flits.size() && (fec_en || plain_checked != 0))
        fail($sformatf("%0d flits with parity and %0d without checked, %0d sent", parity_checked,
                       plain_checked, in_flits.size()));
      if (beats_checked < 4 * in_flits.size()) fail($sformatf("only %0d beats checked", beats_checked));
      if (test_name == "reset") begin
        $display("encoder: %0d flits, %0d beats, %0d parity beats checked, %0d resets, %0d link drops (%0d in a stall), %0d flits restarted",
                 in_flits.size(), beats_checked, parity_checked, resets_seen, links_down,
                 stalled_drops, flits_restarted);
        if (resets_seen == 0 || links_down == 0 || flits_restarted == 0)
          fail("no reset or link drop inside a flit at the encoder");
        done = 1'b1;
      end else begin
        if (errors == 0)
          $display("TEST PASSED (%0d flits, %0d beats, %0d parity beats checked, FEC %s)",
                   in_flits.size(), beats_checked, parity_checked, fec_en ? "on" : "off");
        else $display("TEST FAILED (%0d errors)", errors);
        $finish;
      end
    end
  end

endmodule
