// Link tests: retry counters, directed damage, model cases, lane repair, width change, figures

localparam logic [31:0] WPOL_NEVER = 32'h0010_0000;
localparam logic [31:0] WPOL_X8_ONLY = 32'h0010_0064;

// Counter pair of one direction
typedef struct {
  logic [31:0] tx_flits;
  logic [31:0] rx_flits;
  logic [31:0] crc_errors;
  logic [31:0] naks_tx;
  logic [31:0] naks_rx;
  logic [31:0] replays;
  logic [31:0] retrains;
  logic [31:0] timeouts;
} link_counters_t;

task automatic read_link_counters(input bit die_is_b, output link_counters_t counters);
  if (die_is_b) begin
    die_b.apb.apb_read(CD_TX_FLITS, counters.tx_flits);
    die_b.apb.apb_read(CD_RX_FLITS, counters.rx_flits);
    die_b.apb.apb_read(CD_CRC_ERRS, counters.crc_errors);
    die_b.apb.apb_read(CD_NAKS_TX, counters.naks_tx);
    die_b.apb.apb_read(CD_NAKS_RX, counters.naks_rx);
    die_b.apb.apb_read(CD_REPLAYS, counters.replays);
    die_b.apb.apb_read(CD_RETRAINS, counters.retrains);
    die_b.apb.apb_read(CD_TIMEOUTS, counters.timeouts);
  end else begin
    die_a.apb.apb_read(CD_TX_FLITS, counters.tx_flits);
    die_a.apb.apb_read(CD_RX_FLITS, counters.rx_flits);
    die_a.apb.apb_read(CD_CRC_ERRS, counters.crc_errors);
    die_a.apb.apb_read(CD_NAKS_TX, counters.naks_tx);
    die_a.apb.apb_read(CD_NAKS_RX, counters.naks_rx);
    die_a.apb.apb_read(CD_REPLAYS, counters.replays);
    die_a.apb.apb_read(CD_RETRAINS, counters.retrains);
    die_a.apb.apb_read(CD_TIMEOUTS, counters.timeouts);
  end
endtask

function automatic void check_range(string what, longint seen, longint low, longint high);
  if (seen < low || seen > high)
    tb_error($sformatf("%s reads %0d, expected %0d to %0d", what, seen, low, high));
endfunction

// CD_CRC_ERRS against the windows the monitor framed for that die's receiver. Errors after the
// eighth in a row come after the receiver's own retrain request and may go uncounted. With
// `exact` the receiver frames nothing after that eighth error until data resumes after SYNC.
function automatic void check_crc_errors(string die, longint seen, bit from_b, bit exact = 0);
  int unsigned framed = from_b ? lane_ba.mon.rx_crc_errors : lane_ab.mon.rx_crc_errors;
  int unsigned late = from_b ? lane_ba.mon.rx_crc_after_request : lane_ab.mon.rx_crc_after_request;
  int unsigned counted = from_b ? lane_ba.mon.rx_crc_counted : lane_ab.mon.rx_crc_counted;
  $display("RESULT counters die=%s CD_CRC_ERRS=%0d expected=%0d (%0d failed windows, %0d after a retrain request)",
           die, seen, counted, framed, late);
  if (exact) check_range($sformatf("%s CD_CRC_ERRS", die), seen, counted, counted);
  else check_range($sformatf("%s CD_CRC_ERRS", die), seen, framed - late, framed);
endfunction

// Retry counters of both dies against what the lane models did, once all traffic has drained.
// The flit and NAK counts are exact, CRC errors as check_crc_errors says, and a replay is
// bounded by the events that can start one.
task automatic check_retry_counters(output link_counters_t a, output link_counters_t b);
  read_link_counters(0, a);
  read_link_counters(1, b);
  $display("RESULT counters A: tx_flits %0d rx_flits %0d crc %0d naks_tx %0d naks_rx %0d replays %0d retrains %0d timeouts %0d",
           a.tx_flits, a.rx_flits, a.crc_errors, a.naks_tx, a.naks_rx, a.replays, a.retrains,
           a.timeouts);
  $display("RESULT counters B: tx_flits %0d rx_flits %0d crc %0d naks_tx %0d naks_rx %0d replays %0d retrains %0d timeouts %0d",
           b.tx_flits, b.rx_flits, b.crc_errors, b.naks_tx, b.naks_rx, b.replays, b.retrains,
           b.timeouts);
  $display("RESULT injected A->B: corrupted %0d dropped %0d framed %0d failed %0d; B->A: corrupted %0d dropped %0d framed %0d failed %0d",
           lane_ab.mon.flits_corrupted, lane_ab.mon.flits_dropped, lane_ab.mon.rx_windows,
           lane_ab.mon.rx_crc_errors, lane_ba.mon.flits_corrupted, lane_ba.mon.flits_dropped,
           lane_ba.mon.rx_windows, lane_ba.mon.rx_crc_errors);

  check_range("A CD_TX_FLITS", a.tx_flits, lane_ab.mon.data_flits, lane_ab.mon.data_flits);
  check_range("B CD_TX_FLITS", b.tx_flits, lane_ba.mon.data_flits, lane_ba.mon.data_flits);
  check_range("B CD_RX_FLITS", b.rx_flits, lane_ab.mon.data_flits - lane_ab.mon.replayed_flits,
              lane_ab.mon.data_flits - lane_ab.mon.replayed_flits);
  check_range("A CD_RX_FLITS", a.rx_flits, lane_ba.mon.data_flits - lane_ba.mon.replayed_flits,
              lane_ba.mon.data_flits - lane_ba.mon.replayed_flits);
  check_crc_errors("B", b.crc_errors, 0);
  check_crc_errors("A", a.crc_errors, 1);
  check_range("A CD_NAKS_TX", a.naks_tx, lane_ab.mon.naks, lane_ab.mon.naks);
  check_range("B CD_NAKS_TX", b.naks_tx, lane_ba.mon.naks, lane_ba.mon.naks);
  check_range("A CD_NAKS_RX", a.naks_rx, lane_ba.mon.naks_delivered, lane_ba.mon.naks_delivered);
  check_range("B CD_NAKS_RX", b.naks_rx, lane_ab.mon.naks_delivered, lane_ab.mon.naks_delivered);
  check_range("A CD_REPLAYS", a.replays, lane_ab.mon.replayed_flits > 0 ? 1 : 0,
              a.naks_rx + a.timeouts + a.retrains);
  check_range("B CD_REPLAYS", b.replays, lane_ba.mon.replayed_flits > 0 ? 1 : 0,
              b.naks_rx + b.timeouts + b.retrains);
  if (lane_ab.mon.short_replay_gaps != 0 || lane_ba.mon.short_replay_gaps != 0)
    tb_error($sformatf(
             "replays with fewer than six idle beats in front: %0d A->B, %0d B->A",
             lane_ab.mon.short_replay_gaps,
             lane_ba.mon.short_replay_gaps
             ));
  if (fec_on()) check_fec_counters(a.retrains == 0 && b.retrains == 0);
endtask

// CD_FEC_CORR and CD_FEC_UNCORR of each die against the windows the monitor framed for it, with
// the monitor's own decoder. Exact unless a retrain cut the framing short on one side.
task automatic check_fec_counters(input bit exact);
  logic [31:0] corrected[2];
  logic [31:0] uncorrected[2];
  die_a.apb.apb_read(CD_FEC_CORR, corrected[0]);
  die_a.apb.apb_read(CD_FEC_UNCORR, uncorrected[0]);
  die_b.apb.apb_read(CD_FEC_CORR, corrected[1]);
  die_b.apb.apb_read(CD_FEC_UNCORR, uncorrected[1]);
  $display("RESULT counters fec A: corrected %0d (expected %0d) uncorrected %0d (expected %0d); B: corrected %0d (expected %0d) uncorrected %0d (expected %0d)",
           corrected[0], lane_ba.mon.rx_fec_corrected, uncorrected[0],
           lane_ba.mon.rx_fec_uncorrected, corrected[1], lane_ab.mon.rx_fec_corrected,
           uncorrected[1], lane_ab.mon.rx_fec_uncorrected);
  if (!exact) return;
  check_range("A CD_FEC_CORR", corrected[0], lane_ba.mon.rx_fec_corrected,
              lane_ba.mon.rx_fec_corrected);
  check_range("A CD_FEC_UNCORR", uncorrected[0], lane_ba.mon.rx_fec_uncorrected,
              lane_ba.mon.rx_fec_uncorrected);
  check_range("B CD_FEC_CORR", corrected[1], lane_ab.mon.rx_fec_corrected,
              lane_ab.mon.rx_fec_corrected);
  check_range("B CD_FEC_UNCORR", uncorrected[1], lane_ab.mon.rx_fec_uncorrected,
              lane_ab.mon.rx_fec_uncorrected);
endtask

task automatic verify_retry_counters();
  link_counters_t a;
  link_counters_t b;
  check_retry_counters(a, b);
endtask

task automatic drain_and_check_counters(output link_counters_t a, output link_counters_t b);
  bit ok;
  drain(DRAIN_CYCLES, ok);
  wait_lclk(500);
  check_retry_counters(a, b);
endtask

// Traffic both ways that keeps data flits going for a while
task automatic start_link_traffic(input int packets);
  for (int n = 0; n < packets; n++) begin
    die_a.stream_src.stream_send(8'(n % 4), 8'd1, 8'd0, 1024 + 64 * ($urandom % 48));
    die_b.stream_src.stream_send(8'(n % 4), 8'd2, 8'd0, 1024 + 64 * ($urandom % 48));
  end
  random_axi(1, 24, REGION_RANDOM, 1 << 20, 40, 15);
  random_axi(0, 24, REGION_RANDOM + 48'h100_0000, 1 << 20, 40, 15);
endtask

task automatic wait_for(input string what, ref int unsigned counter, input int unsigned target,
                        input int max_cycles, output bit ok);
  int waited = 0;
  while (counter < target && waited < max_cycles) begin
    wait_lclk(1);
    waited++;
  end
  ok = counter >= target;
  if (!ok) tb_error($sformatf("%s did not happen within %0d cycles", what, max_cycles));
endtask

function automatic logic [31:0] link_config();
  return WIDTH_X16 | SPARE_EN | ($test$plusargs("WPOL") ? WPOL_EN : 32'h0);
endfunction

// Eight flits in a row fail CRC at B: B requests a retrain, and the replay after it loses nothing
task automatic test_retry_burst();
  bit ok;
  link_counters_t a;
  link_counters_t b;
  logic [31:0] errors;
  reset_both();
  bring_up(link_config(), ok);
  if (!ok) return;
  start_link_traffic(32);
  wait_lclk(300);
  lane_ab.mon.corrupt_burst = 8;
  tb_note("eight consecutive A->B flits are damaged");
  wait_for("the damaged burst", lane_ab.mon.rx_crc_errors, 8, 20000, ok);
  drain_and_check_counters(a, b);
  die_b.apb.apb_read(CD_ERR_STS, errors);
  $display("RESULT retry_burst retrains=%0d/%0d crc_b=%0d replays_a=%0d err_sts_b=%h", a.retrains,
           b.retrains, b.crc_errors, a.replays, errors);
  if (b.retrains != 1 || a.retrains > 1)
    tb_error($sformatf("CD_RETRAINS reads %0d at A and %0d at B, expected one retrain requested by B",
                       a.retrains, b.retrains));
  // Damaged flits that arrive after B's retrain request may go uncounted
  if (b.crc_errors > lane_ab.mon.rx_crc_errors ||
      b.crc_errors < lane_ab.mon.rx_crc_errors - lane_ab.mon.rx_crc_after_request)
    tb_error($sformatf("B CD_CRC_ERRS reads %0d, expected %0d (%0d after the retrain request)",
                       b.crc_errors, lane_ab.mon.rx_crc_errors,
                       lane_ab.mon.rx_crc_after_request));
  if (!errors[CD_ERR_RETRAIN_BIT]) tb_error("B CD_ERR_STS.RETRAIN not set after the retrain");
endtask

// Lost ACKs: B's flits vanish, first briefly (one timeout), then until eight timeouts retrain
task automatic test_retry_ack_loss();
  bit ok;
  link_counters_t a;
  link_counters_t b;
  link_counters_t earlier;
  int unsigned aligns;
  int waited;
  reset_both();
  bring_up(link_config(), ok);
  if (!ok) return;

  // One timeout, no retrain
  for (int n = 0; n < 8; n++) die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 4096);
  wait_lclk(300);
  lane_ba.mon.drop_kinds = 'hE;
  lane_ba.mon.drop_flits = -1;
  wait_lclk(450);
  lane_ba.mon.drop_flits = 0;
  drain_and_check_counters(a, b);
  $display("RESULT retry_ack_loss short timeouts_a=%0d retrains=%0d/%0d dropped=%0d", a.timeouts,
           a.retrains, b.retrains, lane_ba.mon.flits_dropped);
  if (a.timeouts == 0) tb_error("no replay timeout while B's ACKs were lost");
  if (a.retrains != 0 || b.retrains != 0) tb_error("a short ACK loss caused a retrain");
  earlier = a;

  // Eight timeouts without ACK progress
  for (int n = 0; n < 24; n++) die_a.stream_src.stream_send(8'd2, 8'd1, 8'd0, 4096);
  wait_lclk(300);
  aligns = lane_ab.mon.aligns;
  lane_ba.mon.drop_flits = -1;
  waited = 0;
  while (lane_ab.mon.aligns == aligns && waited < 20000) begin
    wait_lclk(1);
    waited++;
  end
  lane_ba.mon.drop_flits = 0;
  if (lane_ab.mon.aligns == aligns) tb_error("no retrain within 20000 cycles of lost ACKs");
  drain_and_check_counters(a, b);
  $display("RESULT retry_ack_loss long timeouts_a=%0d retrains=%0d/%0d dropped=%0d",
           a.timeouts - earlier.timeouts, a.retrains, b.retrains, lane_ba.mon.flits_dropped);
  if (a.timeouts - earlier.timeouts != 8)
    tb_error($sformatf("%0d replay timeouts before the retrain, expected 8",
                       a.timeouts - earlier.timeouts));
  if (a.retrains != 1 || b.retrains > 1)
    tb_error($sformatf("CD_RETRAINS reads %0d at A and %0d at B, expected one retrain requested by A",
                       a.retrains, b.retrains));
endtask

// A data flit is damaged in each direction at once under traffic both ways, so each NAK reaches
// a receiver that is discarding after its own error. Both must replay on the NAK, not the timer.
// Raw flits keep both directions back to back, so no idle run ends a discard early, and the
// damage is repeated until one round shows both NAKs arriving into a discard.
task automatic test_nak_cross();
  bit ok;
  bit reached = 0;
  int rounds = 0;
  link_counters_t a;
  link_counters_t b;
  reset_both();
  die_a.apb.apb_write(CD_RTX_CFG, 32'h0808_0FA0);
  die_b.apb.apb_write(CD_RTX_CFG, 32'h0808_0FA0);
  bring_up(link_config(), ok);
  if (!ok) return;
  die_a.flit_src.flit_send(1200);
  die_b.flit_src.flit_send(1200);
  // With FEC on a single bit error is corrected, so the damage must beat the code
  lane_ab.mon.uncorrectable = fec_on();
  lane_ba.mon.uncorrectable = fec_on();
  wait_lclk(400);
  while (!reached && rounds < 8) begin
    int unsigned into_ab = lane_ab.mon.naks_into_discard;
    int unsigned into_ba = lane_ba.mon.naks_into_discard;
    lane_ab.mon.corrupt_next_data = 1;
    lane_ba.mon.corrupt_next_data = 1;
    tb_note("one data flit is damaged in each direction");
    wait_lclk(500);
    reached = lane_ab.mon.naks_into_discard > into_ab && lane_ba.mon.naks_into_discard > into_ba;
    rounds++;
  end
  drain_and_check_counters(a, b);
  $display("RESULT nak_cross rounds=%0d naks_rx=%0d/%0d replays=%0d/%0d timeouts=%0d/%0d into_discard=%0d/%0d",
           rounds, a.naks_rx, b.naks_rx, a.replays, b.replays, a.timeouts, b.timeouts,
           lane_ab.mon.naks_into_discard, lane_ba.mon.naks_into_discard);
  if (!reached)
    tb_error("the NAKs of one round did not both meet a discarding receiver, so the case was not reached");
  if (a.replays == 0 || b.replays == 0) tb_error("a die did not replay after the crossing NAKs");
  if (a.timeouts != 0 || b.timeouts != 0)
    tb_error($sformatf("CD_TIMEOUTS reads %0d at A and %0d at B: recovery waited for the timer",
                       a.timeouts, b.timeouts));
  if (a.retrains != 0 || b.retrains != 0) tb_error("crossing NAKs caused a retrain");
endtask

// A data flit whose beat 1 starts with a zero byte loses its type byte, so the far receiver
// frames the window two beats late, from the second half of that flit into the first half of
// the next. Raw flits with half their bytes zero give such flits, and AXI and stream traffic
// run beside them. The window must fail CRC and the replay must deliver everything once.
task automatic test_frame_slip();
  bit ok;
  link_counters_t a;
  link_counters_t b;
  reset_both();
  bring_up(link_config(), ok);
  if (!ok) return;
  die_a.flit_src.zero_byte_pct = 50;
  die_b.flit_src.zero_byte_pct = 50;
  for (int round = 0; round < 4; round++) begin
    int unsigned made_ab = lane_ab.mon.slips_made;
    int unsigned made_ba = lane_ba.mon.slips_made;
    int waited = 0;
    start_mixed_traffic(8, 2, 60);
    wait_lclk(200);
    lane_ab.mon.slip_flits = 1;
    if (round % 2) lane_ba.mon.slip_flits = 1;
    while ((lane_ab.mon.slip_flits > 0 || lane_ba.mon.slip_flits > 0) && waited < 20000) begin
      if (die_a.flit_src.idle()) die_a.flit_src.flit_send(20);
      if (die_b.flit_src.idle()) die_b.flit_src.flit_send(20);
      wait_lclk(1);
      waited++;
    end
    lane_ab.mon.slip_flits = 0;
    lane_ba.mon.slip_flits = 0;
    drain(DRAIN_CYCLES, ok);
    if (!ok) return;
    $display("RESULT frame_slip round %0d slips=%0d/%0d late_windows=%0d/%0d", round,
             lane_ab.mon.slips_made - made_ab, lane_ba.mon.slips_made - made_ba,
             lane_ab.mon.rx_late_windows, lane_ba.mon.rx_late_windows);
  end
  wait_lclk(500);
  check_retry_counters(a, b);
  $display("RESULT frame_slip slips=%0d/%0d late_windows=%0d/%0d crc=%0d/%0d naks_tx=%0d/%0d replays=%0d/%0d",
           lane_ab.mon.slips_made, lane_ba.mon.slips_made, lane_ab.mon.rx_late_windows,
           lane_ba.mon.rx_late_windows, b.crc_errors, a.crc_errors, b.naks_tx, a.naks_tx,
           a.replays, b.replays);
  if (lane_ab.mon.slips_made != 4 || lane_ba.mon.slips_made != 2)
    tb_error("fewer type bytes were zeroed than planned, so the case was not reached");
  if (lane_ab.mon.rx_late_windows < lane_ab.mon.slips_made ||
      lane_ba.mon.rx_late_windows < lane_ba.mon.slips_made)
    tb_error("a zeroed type byte did not make the far receiver frame two beats late");

  // A slip ahead of a long run fails every window until the run ends, and eight in a row ask
  // for a retrain
  if (lane_ab.mon.rx_retrain_requests == 0 && lane_ba.mon.rx_retrain_requests == 0)
    expect_no_retrain("frame_slip");
endtask

// An idle beat's type byte is hit, once in a gap of twelve idle beats and once right before a
// back-to-back run of flits, in each direction. The false window must fail CRC, and nothing may
// be lost, duplicated or reordered.
task automatic test_frame_false_start();
  bit ok;
  link_counters_t a;
  link_counters_t b;
  reset_both();
  bring_up(link_config(), ok);
  if (!ok) return;
  for (int round = 0; round < 4; round++) begin
    int waited = 0;
    if (round % 2) begin
      lane_ab.mon.false_start_run = 1;
      lane_ba.mon.false_start_run = 1;
    end else begin
      lane_ab.mon.false_start_gap = 1;
      lane_ba.mon.false_start_gap = 1;
    end
    start_mixed_traffic(8, 2, 8);
    while ((lane_ab.mon.false_start_gap + lane_ab.mon.false_start_run +
            lane_ba.mon.false_start_gap + lane_ba.mon.false_start_run) > 0 && waited < 20000) begin
      wait_lclk(1);
      waited++;
    end
    drain(DRAIN_CYCLES, ok);
    if (!ok) return;
    wait_lclk(300);
  end
  lane_ab.mon.false_start_gap = 0;
  lane_ab.mon.false_start_run = 0;
  lane_ba.mon.false_start_gap = 0;
  lane_ba.mon.false_start_run = 0;
  wait_lclk(500);
  check_retry_counters(a, b);
  $display("RESULT frame_false_start made=%0d/%0d false_windows=%0d/%0d crc=%0d/%0d",
           lane_ab.mon.false_starts_made, lane_ba.mon.false_starts_made,
           lane_ab.mon.rx_false_windows, lane_ba.mon.rx_false_windows, b.crc_errors, a.crc_errors);
  if (lane_ab.mon.false_starts_made != 4 || lane_ba.mon.false_starts_made != 4)
    tb_error("fewer idle beats were hit than planned, so the case was not reached");
  if (lane_ab.mon.rx_false_windows < lane_ab.mon.false_starts_made ||
      lane_ba.mon.rx_false_windows < lane_ba.mon.false_starts_made)
    tb_error("a hit idle beat did not make the far receiver frame a window");
  if (lane_ab.mon.rx_retrain_requests == 0 && lane_ba.mon.rx_retrain_requests == 0)
    expect_no_retrain("frame_false_start");
endtask

// Directed cases from the retry model, one per line of the case file
function automatic void clear_case_counts();
  lane_ab.mon.short_replay_gaps = 0;
  lane_ba.mon.short_replay_gaps = 0;
  lane_ab.mon.min_replay_gap = 1000;
  lane_ba.mon.min_replay_gap = 1000;
  lane_ab.mon.replays_cut = 0;
  lane_ab.mon.naks_ahead = 0;
  lane_ab.mon.nak_then_replay = 0;
  lane_ab.mon.naks_dropped = 0;
  lane_ba.mon.naks_dropped = 0;
  lane_ab.mon.lm_flits = 0;
  lane_ba.mon.lm_flits = 0;
  lane_ab.mon.lm_replayed = 0;
  lane_ba.mon.lm_replayed = 0;
endfunction

task automatic prepare_case();
  // The last APB access of the previous case drops PSEL at the edge that saw PREADY, so the
  // reset waits for later edges, and it falls between lclk edges, as a reset of one domain does
  // in the register tests, so the reset check does not race the design's reset
  wait_lclk(8);
  #0.7;
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  lane_ab.mon.drop_flits = 0;
  lane_ba.mon.drop_flits = 0;
  lane_ab.mon.drop_ack_from = -1;
  lane_ba.mon.drop_ack_from = -1;
  lane_ab.mon.corrupt_replay_head = 0;
  lane_ab.mon.corrupt_next_data = 0;
  lane_ab.mon.nak_ahead = -1;
  lane_ba.mon.corrupt_after_nak = 0;
  lane_ab.mon.delay_cycles = 0;
  lane_ba.mon.delay_cycles = 0;
  lane_ab.mon.delay_idle_min = 6;
  lane_ba.mon.delay_idle_min = 6;
  lane_ab.mon.drop_seq = -1;
  lane_ba.mon.drop_seq = -1;
  lane_ab.hold = 0;
  lane_ba.hold = 0;
endtask

// STANDBY off and an idle time of 2,048 cycles, because a narrowed transmitter returns to x16
// before STANDBY and after every idle time, which light traffic would otherwise reach between
// packets
task automatic keep_narrow_width();
  logic [31:0] power;
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[2] = 1'b0;
  power[31:16] = 16'd2048;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
endtask

task automatic bring_up_case(input logic [31:0] wpol_a, input logic [31:0] wpol_b,
                             input bit wpol, output bit ok);
  prepare_case();
  reset_both();
  keep_narrow_width();
  die_a.apb.apb_write(CD_WPOL_CFG, 32'd256);
  die_b.apb.apb_write(CD_WPOL_CFG, 32'd256);
  die_a.apb.apb_write(CD_WPOL_THR, wpol_a);
  die_b.apb.apb_write(CD_WPOL_THR, wpol_b);
  bring_up(WIDTH_X16 | SPARE_EN | (wpol ? WPOL_EN : 32'h0), ok);
  clear_case_counts();
endtask

// Light traffic that keeps both policies measuring, without a backlog
task automatic light_traffic(input bit from_a, input bit from_b, input int packets,
                             input int gap);
  fork
    begin
      for (int n = 0; n < packets; n++) begin
        if (from_a) die_a.stream_src.stream_send(8'd5, 8'd1, 8'd0, 64 + 64 * (n % 2));
        if (from_b) die_b.stream_src.stream_send(8'd6, 8'd1, 8'd0, 64 + 64 * (n % 2));
        wait_lclk(gap);
      end
    end
  join_none
endtask

task automatic expect_no_retrain(input string name);
  logic [31:0] retrains_a;
  logic [31:0] retrains_b;
  die_a.apb.apb_read(CD_RETRAINS, retrains_a);
  die_b.apb.apb_read(CD_RETRAINS, retrains_b);
  if (retrains_a != 0 || retrains_b != 0)
    tb_error($sformatf("%s: CD_RETRAINS reads %0d and %0d, expected none", name, retrains_a,
                       retrains_b));
endtask

task automatic case_width_lm_ack_lost();
  bit ok;
  int unsigned replays;
  int unsigned naks;
  logic [7:0] lm_seq;
  logic [31:0] status;
  logic [31:0] crc_b;
  logic [31:0] timeouts_a;
  int rx_width_b;
  int monitor_width;
  bring_up_case(WPOL_X8_ONLY, WPOL_NEVER, 1, ok);
  if (!ok) return;
  light_traffic(1, 0, 200, 40);

  // B's flits vanish from the moment the LM leaves A, so its ACK of the LM never arrives
  wait_for("a width LM from A", lane_ab.mon.lm_flits, 1, 20000, ok);
  if (!ok) return;
  lm_seq = lane_ab.mon.last_lm_seq;
  replays = lane_ab.mon.replays;
  naks = lane_ba.mon.naks;
  lane_ba.mon.drop_kinds = 'hE;
  lane_ba.mon.drop_flits = -1;
  wait_lclk(lane_delay + 40);
  die_b.apb.apb_read(CD_LINK_STS, status);
  rx_width_b = 16 >> status[7:6];
  wait_for("two timeout replays at A", lane_ab.mon.replays, replays + 2, 20000, ok);
  lane_ba.mon.drop_flits = 0;
  wait_lclk(1000);
  die_a.apb.apb_read(CD_LINK_STS, status);
  monitor_width = lane_ab.mon.link_width;
  die_a.apb.apb_read(CD_TIMEOUTS, timeouts_a);
  drain(DRAIN_CYCLES, ok);
  die_b.apb.apb_read(CD_CRC_ERRS, crc_b);
  $display("RESULT model_cases width_lm_ack_lost lm_seq=%0d rx_width_b=x%0d lm_replayed=%0d timeouts_a=%0d last_nak_ack=%0d naks_b=%0d crc_b=%0d tx_width_code=%0d dropped=%0d",
           lm_seq, rx_width_b, lane_ab.mon.lm_replayed, timeouts_a, lane_ba.mon.last_nak_ack,
           lane_ba.mon.naks - naks, crc_b, status[5:4], lane_ba.mon.flits_dropped);
  if (rx_width_b != 8 || lane_ab.mon.lm_replayed < 2 || timeouts_a < 2)
    tb_error("the case was not reached: B had not switched, or A did not replay the LM on two timeouts");
  expect_no_retrain("width_lm_ack_lost");
  if (status[5:4] != 2'd1 || monitor_width != 8)
    tb_error($sformatf("A transmits at code %0d (monitor x%0d) after the case, expected x8",
                       status[5:4], monitor_width));
  if (lane_ba.mon.naks == naks) tb_error("B sent no NAK after the width LM");
  else if (8'(lane_ba.mon.last_nak_ack - lm_seq) >= 8'd128)
    tb_error("B's last NAK does not cover the width LM");
endtask

task automatic case_width_cross_ack_lost();
  bit ok;
  int unsigned replays_ab;
  int unsigned replays_ba;
  int tx_a;
  int tx_b;
  int widths[2];
  bring_up_case(WPOL_X8_ONLY, WPOL_X8_ONLY, 1, ok);
  if (!ok) return;
  light_traffic(1, 1, 200, 40);

  // Each side's ACK of the other's LM is dropped from the moment that LM leaves, because an
  // ACK riding the next flit would otherwise get through before the drops start
  wait_for("a width LM from A", lane_ab.mon.lm_flits, 1, 20000, ok);
  if (!ok) return;
  lane_ba.mon.drop_ack_from = int'(lane_ab.mon.last_lm_seq);
  lane_ba.mon.drop_kinds = 'hE;
  lane_ba.mon.drop_flits = -1;
  wait_for("a width LM from B", lane_ba.mon.lm_flits, 1, 20000, ok);
  if (!ok) return;
  lane_ab.mon.drop_ack_from = int'(lane_ba.mon.last_lm_seq);
  lane_ab.mon.drop_kinds = 'hE;
  lane_ab.mon.drop_flits = -1;
  replays_ab = lane_ab.mon.replays;
  replays_ba = lane_ba.mon.replays;
  wait_for("a timeout replay at A", lane_ab.mon.replays, replays_ab + 1, 20000, ok);
  wait_for("a timeout replay at B", lane_ba.mon.replays, replays_ba + 1, 20000, ok);
  lane_ab.mon.drop_flits = 0;
  lane_ba.mon.drop_flits = 0;
  lane_ab.mon.drop_ack_from = -1;
  lane_ba.mon.drop_ack_from = -1;
  wait_lclk(1000);
  width_sample("after recovery", tx_a, tx_b);
  widths[0] = lane_ab.mon.link_width;
  widths[1] = lane_ba.mon.link_width;
  drain(DRAIN_CYCLES, ok);
  $display("RESULT model_cases width_cross_ack_lost lm_seq=%0d/%0d lm_replayed=%0d/%0d widths=%0d/%0d dropped=%0d/%0d",
           lane_ab.mon.last_lm_seq, lane_ba.mon.last_lm_seq, lane_ab.mon.lm_replayed,
           lane_ba.mon.lm_replayed, widths[0], widths[1], lane_ab.mon.flits_dropped,
           lane_ba.mon.flits_dropped);
  if (lane_ab.mon.lm_replayed == 0 || lane_ba.mon.lm_replayed == 0)
    tb_error("the case was not reached: a width LM was not replayed after its ACK was lost");
  if (tx_a != 8 || tx_b != 8 || widths[0] != 8 || widths[1] != 8)
    tb_error($sformatf("widths x%0d/x%0d (monitors x%0d/x%0d) after the case, expected x8 both ways",
                       tx_a, tx_b, widths[0], widths[1]));
  expect_no_retrain("width_cross_ack_lost");
endtask

task automatic case_nak_spent_replay_garbled();
  bit ok;
  logic [31:0] naks_b;
  logic [31:0] replays_a;
  bring_up_case(WPOL_NEVER, WPOL_NEVER, 0, ok);
  if (!ok) return;
  wait_lclk(500);
  lane_ab.mon.corrupt_next_data = 1;
  lane_ba.mon.drop_kinds = 'h8;
  lane_ba.mon.drop_flits = 1;
  lane_ab.mon.corrupt_replay_head = 1;
  die_a.axi.axi_read(8'd3, REGION_BASIC, 0, 6, BURST_INCR);
  drain(DRAIN_CYCLES, ok);
  wait_lclk(500);
  die_b.apb.apb_read(CD_NAKS_TX, naks_b);
  die_a.apb.apb_read(CD_REPLAYS, replays_a);
  $display("RESULT model_cases nak_spent_replay_garbled naks_b=%0d replays_a=%0d naks_dropped=%0d",
           naks_b, replays_a, lane_ba.mon.naks_dropped);
  if (lane_ba.mon.naks_dropped != 1 || lane_ab.mon.corrupt_replay_head)
    tb_error("the case did not run as written: the NAK was not dropped or no replay was damaged");
  if (naks_b != 2 || replays_a != 2)
    tb_error($sformatf("NAKs sent by B %0d and replays at A %0d, expected 2 and 2", naks_b,
                       replays_a));
  expect_no_retrain("nak_spent_replay_garbled");
endtask

// B's flits to A are held on the lanes until A's replay timer has run out, then released back
// to back, so that their ACKs reach A while the timeout replay is under way. The first round
// releases as soon as the replay shows on the lanes. If A has too few flits open for that, later
// rounds release earlier, from the replay time the first round measured, until a replay is cut.
localparam int CUT_WARMUP_FLITS = 48;
localparam int CUT_BURST_FLITS = 24;
localparam int CUT_LEAD_STEP = 4;
localparam int CUT_LEAD_MAX = 64;
localparam int CUT_HOLD_MAX = 4000;

task automatic case_replay_cut_by_ack();
  bit ok;
  int rounds = 0;
  int lead_used = -1;
  int replay_after = -1;
  int unsigned cuts = 0;
  int unsigned cuts_idle = 0;
  int unsigned naks_b;
  logic [31:0] timeouts_a;
  logic [31:0] naks_rx_a;
  bring_up_case(WPOL_NEVER, WPOL_NEVER, 0, ok);
  if (!ok) return;
  naks_b = lane_ba.mon.naks;

  // Raw flits first, so that A's RAW class holds lent credits for a long burst
  die_a.flit_src.flit_send(CUT_WARMUP_FLITS);
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;
  wait_lclk(300);

  for (int lead = 0; lead <= CUT_LEAD_MAX && cuts == 0; lead += CUT_LEAD_STEP) begin
    int unsigned flits_before = lane_ab.mon.data_flits;
    int unsigned replayed_before = lane_ab.mon.replayed_flits;
    int unsigned cut_before = lane_ab.mon.replays_cut;
    longint unsigned first_done;
    longint unsigned release_at;
    int waited = 0;
    bit replayed;
    bit idle_cut;
    lane_ba.hold = 1;
    die_a.flit_src.flit_send(CUT_BURST_FLITS);
    while (lane_ab.mon.data_flits == flits_before && waited < CUT_HOLD_MAX) begin
      wait_lclk(1);
      waited++;
    end
    first_done = lclk_cycle;
    release_at = replay_after < 0 ? first_done + CUT_HOLD_MAX
                                  : first_done + longint'(replay_after - lead);
    while (lane_ab.mon.replayed_flits == replayed_before && lclk_cycle < release_at) wait_lclk(1);
    replayed = lane_ab.mon.replayed_flits != replayed_before;
    if (replay_after < 0 && replayed) replay_after = int'(lclk_cycle - first_done);
    tb_note($sformatf("B's flits released, %0d beats held, last held ACK %0d, A sent up to flit %0d",
                      lane_ba.held.size(), lane_ba.last_held_ack, 8'(lane_ab.mon.next_seq - 8'd1)));
    lane_ba.hold = 0;
    rounds++;
    if (replay_after < 0) begin
      tb_error($sformatf("A did not replay within %0d cycles while B's flits were held",
                         CUT_HOLD_MAX));
      break;
    end
    drain(DRAIN_CYCLES, ok);
    if (!ok) return;
    wait_lclk(300);

    // A replay that stopped short and went idle is seen only here, a cut followed by new
    // flits or by a later replayed flit is counted by the monitor
    idle_cut = lane_ab.mon.last_was_replay &&
        lane_ab.mon.last_data_seq != 8'(lane_ab.mon.next_seq - 8'd1);
    if (lane_ab.mon.replays_cut != cut_before || idle_cut) begin
      cuts++;
      if (idle_cut) cuts_idle++;
      lead_used = lead;
    end
    $display("RESULT model_cases replay_cut_by_ack round %0d lead=%0d replayed=%0d cut=%0d held_beats=%0d",
             rounds, lead, replayed, lane_ab.mon.replays_cut != cut_before || idle_cut,
             lane_ba.beats_held);
  end

  die_a.apb.apb_read(CD_TIMEOUTS, timeouts_a);
  die_a.apb.apb_read(CD_NAKS_RX, naks_rx_a);
  $display("RESULT model_cases replay_cut_by_ack rounds=%0d holds=%0d most_held=%0d replay_after=%0d lead=%0d cuts=%0d idle_cuts=%0d replays=%0d timeouts_a=%0d naks_rx_a=%0d min_gap_beats=%0d",
           rounds, lane_ba.holds_made, lane_ba.most_held, replay_after, lead_used, cuts, cuts_idle,
           lane_ab.mon.replays, timeouts_a, naks_rx_a, lane_ab.mon.min_replay_gap);
  if (cuts == 0) tb_error("no replay was cut short by an ACK, so the case was not reached");
  if (timeouts_a == 0) tb_error("A counted no replay timeout while B's flits were held");
  if (lane_ba.mon.naks != naks_b || naks_rx_a != 0)
    tb_error($sformatf("B sent %0d NAKs and A counted %0d, expected none without damage",
                       lane_ba.mon.naks - naks_b, naks_rx_a));
  if (lane_ab.mon.short_replay_gaps != 0)
    tb_error("a replay started after fewer than six idle beats");
  expect_no_retrain("replay_cut_by_ack");
endtask

task automatic case_nak_in_replay_gap();
  bit ok;
  bring_up_case(WPOL_NEVER, WPOL_NEVER, 0, ok);
  if (!ok) return;
  for (int n = 0; n < 8; n++) begin
    die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 4096);
    die_b.stream_src.stream_send(8'd1, 8'd1, 8'd0, 4096);
  end
  for (int round = 0; round < 6 && lane_ab.mon.nak_then_replay == 0; round++) begin
    wait_lclk(400);
    lane_ba.mon.corrupt_after_nak = 1;
    lane_ab.mon.corrupt_next_data = 1;
  end
  drain(DRAIN_CYCLES, ok);
  $display("RESULT model_cases nak_in_replay_gap nak_then_replay=%0d min_gap_beats=%0d",
           lane_ab.mon.nak_then_replay, lane_ab.mon.min_replay_gap);
  if (lane_ab.mon.nak_then_replay == 0)
    tb_error("A never sent a NAK inside its gap before a replay, so the case was not reached");
  if (lane_ab.mon.short_replay_gaps != 0)
    tb_error("a replay started after fewer than six idle beats behind the NAK");
  expect_no_retrain("nak_in_replay_gap");
endtask

task automatic run_model_case(input string name);
  int errors_before = int'(error_count);
  tb_note($sformatf("model case %s", name));
  case (name)
    "width_lm_ack_lost": case_width_lm_ack_lost();
    "width_cross_ack_lost": case_width_cross_ack_lost();
    "nak_spent_replay_garbled": case_nak_spent_replay_garbled();
    "replay_cut_by_ack": case_replay_cut_by_ack();
    "nak_in_replay_gap": case_nak_in_replay_gap();
    default: tb_error($sformatf("model case %s has no scenario in the testbench", name));
  endcase
  $display("RESULT model_cases %s %s", name, int'(error_count) == errors_before ? "pass" : "fail");
endtask

// Every case named in the file runs, or only the one given by +CASE
task automatic test_model_cases_file();
  string only = "";
  string line;
  int file;
  int cases = 0;
  void'($value$plusargs("CASE=%s", only));
  file = $fopen("dv/tests/cases/model_cases.txt", "r");
  if (file == 0) begin
    tb_error("dv/tests/cases/model_cases.txt cannot be read");
    return;
  end
  watchdog_cycles = 2000000;
  while ($fgets(line, file) > 0) begin
    int colon = -1;
    string name;
    if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == ":") begin
        colon = i;
        break;
      end
    end
    if (colon <= 0) begin
      tb_error($sformatf("model case line without a name: %s", line));
      continue;
    end
    name = line.substr(0, colon - 1);
    if (only != "" && name != only) continue;
    cases++;
    set_loss(0);
    run_model_case(name);
  end
  $fclose(file);
  if (cases == 0) tb_error($sformatf("no model case ran (CASE=%s)", only));
endtask

// Three lanes of A die one after another: two spares keep x16, the third failure gives x8
task automatic test_lane_repair_multi();
  bit ok;
  int dead[3];
  int width_code[3] = '{0, 0, 1};
  logic [31:0] status_a;
  logic [31:0] status_b;
  logic [31:0] lanes;
  logic [31:0] retrains;
  dead[0] = fail_lane;
  dead[1] = (fail_lane + 5) % 16;
  dead[2] = (fail_lane + 11) % 16;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  for (int step = 0; step < 3; step++) begin
    start_link_traffic(24);
    wait_lclk(300);
    lane_ab.dead_from[dead[step]] = longint'(lane_ab.cycle) + 1;
    tb_note($sformatf("A transmit lane %0d fails", dead[step]));
    drain(DRAIN_CYCLES * 2, ok);
    if (!ok) return;
    die_a.apb.apb_read(CD_LINK_STS, status_a);
    die_b.apb.apb_read(CD_LINK_STS, status_b);
    die_b.apb.apb_read(CD_LANE_STS, lanes);
    die_a.apb.apb_read(CD_RETRAINS, retrains);
    $display("RESULT lane_repair_multi failures=%0d tx_width_a=%0d rx_width_b=%0d lane_sts_b=%h retrains_a=%0d",
             step + 1, status_a[5:4], status_b[7:6], lanes, retrains);
    if (status_a[5:4] != 2'(width_code[step]) || status_b[7:6] != 2'(width_code[step]))
      tb_error($sformatf("after %0d failures A->B runs at codes %0d/%0d, expected %0d", step + 1,
                         status_a[5:4], status_b[7:6], width_code[step]));
    if (status_a[7:6] != 2'd0 || status_b[5:4] != 2'd0)
      tb_error("B->A left x16 although its lanes are sound");
    for (int d = 0; d <= step; d++)
      if (lanes[dead[d]] !== 1'b0)
        tb_error($sformatf("die B CD_LANE_STS %h still shows dead lane %0d", lanes, dead[d]));
  end
endtask

// Widths of both directions from the registers, printed while a test runs
task automatic width_sample(input string label, output int tx_a, output int tx_b);
  logic [31:0] status_a;
  logic [31:0] status_b;
  die_a.apb.apb_read(CD_LINK_STS, status_a);
  die_b.apb.apb_read(CD_LINK_STS, status_b);
  tx_a = 16 >> status_a[5:4];
  tx_b = 16 >> status_b[5:4];
  $display("RESULT width @%0d %s A->B x%0d (rx x%0d) B->A x%0d (rx x%0d)", lclk_cycle, label, tx_a,
           16 >> status_b[7:6], tx_b, 16 >> status_a[7:6]);
endtask

// Load of the busier direction in percent, as the width policy counts it: four beats per data flit
function automatic real policy_load(int unsigned flits_ab, int unsigned flits_ba, longint cycles);
  int unsigned flits = flits_ab > flits_ba ? flits_ab : flits_ba;
  return percent(4.0 * real'(flits), real'(cycles));
endfunction

// One phase of 1 KiB packets from A at a fixed gap. A "reach" phase must end at the given width
// and never go below it; a "hold" phase must keep it throughout.
task automatic width_phase(input string label, input int gap, input int packets, input int target,
                           input bit hold, input int window, output longint unsigned narrowed_at);
  longint unsigned start = lclk_cycle;
  int unsigned flits_ab = lane_ab.mon.data_flits;
  int unsigned flits_ba = lane_ba.mon.data_flits;
  int tx_a;
  int tx_b;
  int narrowest = 16;
  int widest = 4;
  bit reached = 0;
  narrowed_at = 0;
  fork
    for (int n = 0; n < packets; n++) begin
      die_a.stream_src.stream_send(8'd2, 8'd1, 8'd0, 1024);
      wait_lclk(gap);
    end
    while (lclk_cycle - start < longint'(gap) * packets) begin
      wait_lclk(100);
      width_sample(label, tx_a, tx_b);
      if (tx_a < narrowest) narrowest = tx_a;
      if (tx_a > widest) widest = tx_a;
      if (tx_a < 16 && narrowed_at == 0) narrowed_at = lclk_cycle;
      if (!hold && reached && tx_a > target)
        tb_error($sformatf("%s phase widened from x%0d to x%0d under a steady load", label, target,
                           tx_a));
      if (tx_a == target) reached = 1;
    end
  join
  $display("RESULT width_policy phase %s gap=%0d load=%0.1f%% widths x%0d..x%0d end x%0d", label, gap,
           policy_load(lane_ab.mon.data_flits - flits_ab, lane_ba.mon.data_flits - flits_ba,
                       longint'(lclk_cycle - start)), narrowest, widest, tx_a);
  if (narrowest < target)
    tb_error($sformatf("%s phase went down to x%0d, below x%0d", label, narrowest, target));
  if (hold && widest > target)
    tb_error($sformatf("%s phase widened to x%0d although the load stays under the widening threshold",
                       label, widest));
  if (tx_a != target)
    tb_error($sformatf("%s phase ends at x%0d, expected x%0d", label, tx_a, target));
endtask

// Steady light load narrows to x8 and then x4, widening needs one and a half times the threshold,
// and a backlog widens at once. Gaps stay under CD_PWR_CFG.IDLE, which is raised for that, and
// BACKLOG is raised above one 1 KiB segment, which the packer offers whole.
task automatic test_width_policy();
  bit ok;
  int window = 512;
  int tx_a;
  int tx_b;
  longint unsigned heavy_end;
  longint unsigned narrowed_at;
  reset_both();
  keep_narrow_width();
  die_a.apb.apb_write(CD_WPOL_CFG, 32'(window));
  die_b.apb.apb_write(CD_WPOL_CFG, 32'(window));
  die_a.apb.apb_write(CD_WPOL_THR, 32'h0050_0C1E);
  die_b.apb.apb_write(CD_WPOL_THR, 32'h0050_0C1E);
  bring_up(WIDTH_X16 | SPARE_EN | WPOL_EN, ok);
  if (!ok) return;

  // A backlog first, so that every round starts at x16 with a window that restarted under traffic
  for (int round = 0; round <= 2; round++) begin
    longint unsigned phase_start;
    int widen_cycles = -1;
    for (int n = 0; n < 8; n++) die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 4096);
    phase_start = lclk_cycle;
    while (!die_a.stream_src.idle()) begin
      if (widen_cycles < 0 && lane_ab.mon.link_width == 16)
        widen_cycles = int'(lclk_cycle - phase_start);
      wait_lclk(1);
    end
    heavy_end = lclk_cycle;
    width_sample("heavy", tx_a, tx_b);
    $display("RESULT width_policy round %0d back to x16 after %0d cycles of backlog", round,
             widen_cycles);
    if (widen_cycles < 0 || widen_cycles >= window)
      tb_error("the width did not return to x16 within a window of backlog");
    if (round == 2) break;

    // Load between the thresholds, then above X8 but under one and a half times it
    width_phase("medium", 100, 24, 8, 0, window, narrowed_at);
    if (narrowed_at != 0 && narrowed_at < heavy_end + longint'(window) - 64)
      tb_error($sformatf("narrowed %0d cycles after the backlog ended, before a whole window",
                         narrowed_at - heavy_end));
    width_phase("x8 hold", 60, 40, 8, 1, window, narrowed_at);

    // Under X4, then above X4 but under one and a half times it, then almost idle
    width_phase("light", 400, 6, 4, 0, window, narrowed_at);
    width_phase("x4 hold", 150, 16, 4, 1, window, narrowed_at);
    width_phase("very light", 1500, 2, 4, 1, window, narrowed_at);
  end
  $display("RESULT width_policy width_changes=%0d/%0d", lane_ab.mon.width_changes,
           lane_ba.mon.width_changes);
endtask

// Each direction narrows on its own, then both at once, under traffic
task automatic test_width_both();
  bit ok;
  int tx_a;
  int tx_b;
  bring_up_case(WPOL_NEVER, WPOL_X8_ONLY, 1, ok);
  if (!ok) return;
  light_traffic(1, 1, 60, 40);
  wait_lclk(3000);
  width_sample("B alone", tx_a, tx_b);
  if (tx_a != 16 || tx_b != 8) tb_error("only B->A should have narrowed");
  die_a.apb.apb_write(CD_WPOL_THR, WPOL_X8_ONLY);
  die_b.apb.apb_write(CD_WPOL_THR, WPOL_NEVER);
  for (int n = 0; n < 6; n++) begin
    die_a.stream_src.stream_send(8'd3, 8'd1, 8'd0, 4096);
    die_b.stream_src.stream_send(8'd3, 8'd1, 8'd0, 4096);
  end
  light_traffic(1, 1, 60, 40);
  wait_lclk(4000);
  width_sample("A alone", tx_a, tx_b);
  if (tx_a != 8 || tx_b != 16) tb_error("only A->B should have narrowed");
  die_b.apb.apb_write(CD_WPOL_THR, WPOL_X8_ONLY);
  for (int n = 0; n < 6; n++) begin
    die_a.stream_src.stream_send(8'd4, 8'd1, 8'd0, 4096);
    die_b.stream_src.stream_send(8'd4, 8'd1, 8'd0, 4096);
  end
  light_traffic(1, 1, 60, 40);
  wait_lclk(4000);
  width_sample("both", tx_a, tx_b);
  if (tx_a != 8 || tx_b != 8) tb_error("both directions should have narrowed");
  $display("RESULT width_both width_changes=%0d/%0d", lane_ab.mon.width_changes,
           lane_ba.mon.width_changes);
endtask

// The width LM fails CRC, so the replay from it goes at the old width and switches again
task automatic test_width_replay_lm();
  bit ok;
  int width;
  bring_up_case(WPOL_X8_ONLY, WPOL_NEVER, 1, ok);
  if (!ok) return;
  lane_ab.mon.corrupt_lm = 1;
  light_traffic(1, 1, 150, 40);
  wait_for("a replay of A's width LM", lane_ab.mon.lm_replayed, 1, 20000, ok);
  wait_lclk(1000);
  width = lane_ab.mon.link_width;
  drain(DRAIN_CYCLES, ok);
  $display("RESULT width_replay_lm lm_flits=%0d lm_replayed=%0d replays=%0d width_after=x%0d",
           lane_ab.mon.lm_flits, lane_ab.mon.lm_replayed, lane_ab.mon.replays, width);
  if (width != 8) tb_error("A was not at x8 after the replayed LM");
  expect_no_retrain("width_replay_lm");
endtask

// Idle round trip from AR handshake to first R beat at die A
task automatic idle_read_round_trip(output longint cycles);
  longint unsigned start;
  int waited = 0;
  die_a.axi.axi_read(8'd7, REGION_BASIC, 0, 6, BURST_INCR);
  while (!(die_a.s_axi_arvalid === 1'b1 && die_a.s_axi_arready === 1'b1) && waited < 5000) begin
    @(posedge lclk);
    waited++;
  end
  start = lclk_cycle;
  while (!(die_a.s_axi_rvalid === 1'b1 && die_a.s_axi_rready === 1'b1) && waited < 5000) begin
    @(posedge lclk);
    waited++;
  end
  cycles = longint'(lclk_cycle - start);
endtask

// Sustained 64-byte reads, 128 outstanding, against 64 bytes per cycle
task automatic measure_reads(input int reads, output real pct);
  longint unsigned first = 0;
  longint unsigned last = 0;
  longint unsigned beats = 0;
  for (int n = 0; n < reads; n++)
    die_a.axi.axi_read(8'(n % 16), REGION_STREAM + 48'(n * 64), 0, 6, BURST_INCR);
  fork
    begin
      while (beats < longint'(reads)) begin
        @(posedge lclk);
        if (die_a.s_axi_rvalid === 1'b1 && die_a.s_axi_rready === 1'b1) begin
          if (beats == 0) first = lclk_cycle;
          beats++;
          last = lclk_cycle;
        end
      end
    end
    begin
      wait_lclk(DRAIN_CYCLES);
    end
  join_any
  disable fork;
  pct = percent(real'(beats), real'(last - first + 1));
endtask

// One phase of 1 KiB packets from one die at a fixed gap, which must end at the width the
// policy gives for its load. A gap of zero sends a backlog of eight 4 KiB packets instead.
task automatic width_pair_phase(input bit from_b, input string label, input int gap,
                                input int packets, input int target);
  bit ok;
  int tx_a;
  int tx_b;
  int tx;
  if (gap == 0) begin
    for (int n = 0; n < 8; n++)
      if (from_b) die_b.stream_src.stream_send(8'd2, 8'd1, 8'd0, 4096);
      else die_a.stream_src.stream_send(8'd2, 8'd1, 8'd0, 4096);
    while (!(from_b ? die_b.stream_src.idle() : die_a.stream_src.idle())) wait_lclk(16);
  end else begin
    for (int n = 0; n < packets; n++) begin
      if (from_b) die_b.stream_src.stream_send(8'd2, 8'd1, 8'd0, 1024);
      else die_a.stream_src.stream_send(8'd2, 8'd1, 8'd0, 1024);
      wait_lclk(gap);
    end
  end
  width_sample(label, tx_a, tx_b);
  tx = from_b ? tx_b : tx_a;
  if (tx != target)
    tb_error($sformatf("%s %s phase ends at x%0d, expected x%0d", from_b ? "B->A" : "A->B", label,
                       tx, target));
endtask

// Every width pair in each direction, one direction at a time while the other keeps x16.
// A 1 KiB packet is five data flits, so a gap of 400 cycles is a load of 5 percent (under X4),
// and a gap of 90 is 22 percent (under X8 and above one and a half times X4).
task automatic test_width_pairs();
  bit ok;
  reset_both();
  keep_narrow_width();
  die_a.apb.apb_write(CD_WPOL_CFG, 32'd512);
  die_b.apb.apb_write(CD_WPOL_CFG, 32'd512);
  die_a.apb.apb_write(CD_WPOL_THR, WPOL_NEVER);
  die_b.apb.apb_write(CD_WPOL_THR, WPOL_NEVER);
  bring_up(WIDTH_X16 | SPARE_EN | WPOL_EN, ok);
  if (!ok) return;
  for (int direction = 0; direction < 2; direction++) begin
    automatic bit from_b = direction[0];
    if (from_b) begin
      die_a.apb.apb_write(CD_WPOL_THR, WPOL_NEVER);
      die_b.apb.apb_write(CD_WPOL_THR, 32'h0050_0C1E);
    end else die_a.apb.apb_write(CD_WPOL_THR, 32'h0050_0C1E);
    width_pair_phase(from_b, "backlog", 0, 0, 16);
    width_pair_phase(from_b, "light from x16", 400, 10, 4);
    width_pair_phase(from_b, "medium from x4", 90, 44, 8);
    width_pair_phase(from_b, "light from x8", 400, 10, 4);
    width_pair_phase(from_b, "backlog from x4", 0, 0, 16);
    width_pair_phase(from_b, "medium from x16", 90, 44, 8);
    width_pair_phase(from_b, "backlog from x8", 0, 0, 16);
    drain(DRAIN_CYCLES, ok);
  end
  $display("RESULT width_pairs width_changes=%0d/%0d", lane_ab.mon.width_changes,
           lane_ba.mon.width_changes);
  for (int w = 0; w < 3; w++)
    for (int v = 0; v < 3; v++)
      if (w != v)
        $display("RESULT width_pairs x%0d to x%0d: A->B %0d B->A %0d", 16 >> w, 16 >> v,
                 lane_ab.mon.width_pairs[w][v], lane_ba.mon.width_pairs[w][v]);
endtask

// Source stalled inside a message on die A while die B's traffic needs A's ACKs, credit
// updates and answers to its starved flags. A holds those control flits while the message is
// under way, for at most 32 cycles of owing, and the test measures what that costs B.

localparam int STALL_CYCLES = 1500;
localparam int STALL_BEATS = 20;
localparam int STALL_SETTLE = 64;
localparam int STALL_PACKETS = 20;
localparam int STALL_RAW_FLITS = 24;
localparam int STALL_RAW_START = 900;
localparam int RAW_CLASS = 4;
// The longest time cd_rtx holds a due ACK or credit update behind a message under way
localparam int CONTROL_HOLD = 32;
// From the last beat of a flit at A's pins to the first beat of A's answer at its pins: the
// receive path to the verdict (5), a flit in progress (4), the transmit pipeline and lane
// register (4), and 3 for the owed flags between cd_rtx and cd_crd
localparam int TURNAROUND = 16;
// A larger jump of one header's grant is a loan from the pool, not freed rows
localparam int LOAN_ROWS = 16;

typedef struct {
  logic [7:0] seq;
  longint unsigned arrived;
} owed_ack_t;

typedef struct {
  longint ack_max;
  longint unsigned ack_at;
  int unsigned acks;
  longint credit_max;
  longint unsigned credit_at;
  int unsigned credits;
  longint answer_max;
  longint unsigned answer_at;
  int unsigned answers;
  longint gap_max;
  longint unsigned gap_at;
  int unsigned a_data_flits;
  int unsigned a_control_flits;
  int unsigned b_data_flits;
  int unsigned b_starved_flits;
} stall_stats_t;

// Index 0 the W stall, 1 the stream stall, 2 the whole run
stall_stats_t stall_stats[3];
int stall_window = -1;
longint unsigned stall_settled = 0;
longint loan_delay = -1;
longint unsigned loan_at = 0;
int loan_rows = 0;
int loan_class = -1;

function automatic void stall_clear();
  for (int w = 0; w < 3; w++) begin
    stall_stats[w] = '{default: 0};
    stall_stats[w].ack_max = -1;
    stall_stats[w].credit_max = -1;
    stall_stats[w].answer_max = -1;
    stall_stats[w].gap_max = -1;
  end
endfunction

// kind 0 ACK, 1 credit row, 2 starved answer, 3 time without ACK progress at B
function automatic void stall_note(int kind, longint delay, longint unsigned at);
  for (int w = 0; w < 3; w++) begin
    if (w != 2 && w != stall_window) continue;
    case (kind)
      0: begin
        stall_stats[w].acks++;
        if (delay > stall_stats[w].ack_max) begin
          stall_stats[w].ack_max = delay;
          stall_stats[w].ack_at = at;
        end
      end
      1: begin
        stall_stats[w].credits++;
        if (delay > stall_stats[w].credit_max) begin
          stall_stats[w].credit_max = delay;
          stall_stats[w].credit_at = at;
        end
      end
      2: begin
        stall_stats[w].answers++;
        if (delay > stall_stats[w].answer_max) begin
          stall_stats[w].answer_max = delay;
          stall_stats[w].answer_at = at;
        end
      end
      default: begin
        if (delay > stall_stats[w].gap_max) begin
          stall_stats[w].gap_max = delay;
          stall_stats[w].gap_at = at;
        end
      end
    endcase
  end
endfunction

function automatic void stall_count_flit(bit from_a, bit data, bit starved, longint unsigned at);
  for (int w = 0; w < 3; w++) begin
    if (w != 2 && w != stall_window) continue;
    if (from_a && (w == 2 || at >= stall_settled)) begin
      if (data) stall_stats[w].a_data_flits++;
      else stall_stats[w].a_control_flits++;
    end
    if (!from_a && data) stall_stats[w].b_data_flits++;
    if (!from_a && starved) stall_stats[w].b_starved_flits++;
  end
endfunction

// Runs from an idle link. Stamps are monitor cycles: a flit's first beat at the transmitting
// pins, a sink beat at its handshake. B's flits reach A's pins lane_delay cycles later.
task automatic watch_control_delays();
  owed_ack_t acks_owed[$];
  longint unsigned starved_arrivals[$];
  longint unsigned rows_freed_at[$];
  int unsigned seen_ab = lane_ab.mon.flits;
  int unsigned seen_ba = lane_ba.mon.flits;
  int unsigned new_ba = lane_ba.mon.new_data_flits;
  logic [7:0] st_granted = lane_ab.mon.credit[ST_CLASS];
  logic [7:0] raw_granted = lane_ab.mon.credit[RAW_CLASS];
  int early_rows = 0;
  int next_message = lane_ba.mon.stream_message_beats.size();
  longint done_beats = 0;
  longint done_slots = 0;
  longint rows_counted;
  longint unsigned base_beats = die_a.stream_sink.beats;
  longint unsigned outstanding_since = 0;
  longint unsigned first_starved = 0;
  int first_starved_class = -1;
  longint unsigned now;
  longint unsigned arrived;
  longint unsigned start;
  longint delivered;
  longint read_slots;
  logic [7:0] ack;
  int st_rows;
  int raw_rows;
  bit fresh;
  bit progress;
  for (int m = 0; m < next_message; m++) done_slots += lane_ba.mon.stream_message_slots[m];
  rows_counted = done_slots / 4;
  forever begin
    @(negedge lclk);
    now = lane_ab.mon.cycle - 1;

    // B's flits at A's pins
    if (lane_ba.mon.flits != seen_ba) begin
      arrived = lane_ba.mon.flit_start + 3 + longint'(lane_delay);
      fresh = lane_ba.mon.new_data_flits != new_ba;
      seen_ba = lane_ba.mon.flits;
      new_ba = lane_ba.mon.new_data_flits;
      if (fresh) begin
        if (acks_owed.size() == 0) outstanding_since = lane_ba.mon.flit_start;
        acks_owed.push_back('{seq: lane_ba.mon.last_data_seq, arrived: arrived});
      end
      if (lane_ba.mon.starved != '0) begin
        starved_arrivals.push_back(arrived);
        if (first_starved == 0) begin
          first_starved = arrived;
          first_starved_class = lane_ba.mon.starved[RAW_CLASS] ? RAW_CLASS : ST_CLASS;
        end
      end
      stall_count_flit(0, fresh, lane_ba.mon.starved != '0, lane_ba.mon.flit_start);
    end

    // ST rows freed at A's m_axis: a message's header and side slots go with its first beat
    delivered = longint'(die_a.stream_sink.beats - base_beats);
    while (next_message < lane_ba.mon.stream_message_beats.size() &&
           delivered >= done_beats + lane_ba.mon.stream_message_beats[next_message]) begin
      done_beats += lane_ba.mon.stream_message_beats[next_message];
      done_slots += lane_ba.mon.stream_message_slots[next_message];
      next_message++;
    end
    read_slots = done_slots;
    if (next_message < lane_ba.mon.stream_message_beats.size() && delivered > done_beats)
      read_slots += lane_ba.mon.stream_message_slots[next_message] -
          4 * (lane_ba.mon.stream_message_beats[next_message] - (delivered - done_beats));
    while (rows_counted < read_slots / 4) begin
      rows_counted++;
      if (early_rows > 0) early_rows--;
      else rows_freed_at.push_back(now);
    end

    // A's flits at A's pins
    if (lane_ab.mon.flits != seen_ab) begin
      start = lane_ab.mon.flit_start;
      ack = lane_ab.mon.last_ack;
      st_rows = int'(8'(lane_ab.mon.credit[ST_CLASS] - st_granted));
      raw_rows = int'(8'(lane_ab.mon.credit[RAW_CLASS] - raw_granted));
      progress = 0;
      seen_ab = lane_ab.mon.flits;
      st_granted = lane_ab.mon.credit[ST_CLASS];
      raw_granted = lane_ab.mon.credit[RAW_CLASS];
      stall_count_flit(1, lane_ab.mon.last_kind == 1, 0, start);

      while (acks_owed.size() > 0 && 8'(ack - acks_owed[0].seq) < 8'd128) begin
        stall_note(0, longint'(start) - longint'(acks_owed[0].arrived), start);
        void'(acks_owed.pop_front());
        progress = 1;
      end
      // B's replay timer restarts on ACK progress, lane_delay after A sent it
      if (progress) begin
        stall_note(3, longint'(start) + lane_delay - longint'(outstanding_since), start);
        outstanding_since = start + longint'(lane_delay);
      end

      while (starved_arrivals.size() > 0 && starved_arrivals[0] < start) begin
        stall_note(2, longint'(start) - longint'(starved_arrivals[0]), start);
        void'(starved_arrivals.pop_front());
      end

      // Rows granted before m_axis shows them freed cover the next ones seen there. More than
      // LOAN_ROWS beyond the freed rows is a loan.
      while (st_rows > 0 && rows_freed_at.size() > 0) begin
        stall_note(1, longint'(start) - longint'(rows_freed_at[0]), start);
        void'(rows_freed_at.pop_front());
        st_rows--;
      end
      if (st_rows <= LOAN_ROWS) early_rows += st_rows;

      // The first loan after B's first starved flag
      if (first_starved != 0 && loan_class < 0 &&
          (first_starved_class == RAW_CLASS ? raw_rows : st_rows) > LOAN_ROWS) begin
        loan_delay = longint'(start) - longint'(first_starved);
        loan_at = start;
        loan_rows = first_starved_class == RAW_CLASS ? raw_rows : st_rows;
        loan_class = first_starved_class;
      end
    end
  end
endtask

// B streams to A at full rate through the stall. Late in the stall it also sends raw flits
// into a slow m_flit, so that RAW runs out of credit and flags starved in every header.
task automatic stall_reverse_stream();
  for (int n = 0; n < STALL_PACKETS; n++)
    die_b.stream_src.stream_send(8'(n % 4), 8'd9, 8'(n), 4096);
endtask

task automatic stall_reverse_raw();
  die_a.flit_sink.ready_pct = 5;
  die_b.flit_src.flit_send(STALL_RAW_FLITS);
endtask

task automatic stall_window_open(input int window);
  stall_settled = lclk_cycle + STALL_SETTLE;
  stall_window = window;
endtask

task automatic test_source_stall();
  bit ok;
  logic [31:0] power;
  logic [31:0] credit_cfg;
  logic [31:0] retry_cfg;
  link_counters_t a;
  link_counters_t b;
  int unsigned writes_ab = axi_ab.writes_checked;
  int unsigned beats_ab = stream_ab.beats_checked;
  int unsigned beats_ba = stream_ba.beats_checked;
  int unsigned raw_ba = flit_ba.flits_checked;
  int unsigned trainings_ab;
  int unsigned trainings_ba;
  int w_beats = 0;
  int waited = 0;
  int stream_base;
  longint bound_owed;
  longint bound_loan = CONTROL_HOLD + TURNAROUND;
  longint bound_answer = STARVED_ANSWER_X16;
  longint bound_gap;
  string names[3] = '{"w_stall", "stream_stall", "whole_run"};

  // STANDBY off, so that a wake never adds to a delay. A's stream segments wait the longest
  // ST_FLUSH for more beats, so the stream stall keeps its message under way.
  stall_clear();
  reset_both();
  die_a.apb.apb_read(CD_PWR_CFG, power);
  power[2] = 1'b0;
  die_a.apb.apb_write(CD_PWR_CFG, power);
  die_b.apb.apb_write(CD_PWR_CFG, power);
  die_a.apb.apb_read(CD_CRD_CFG, credit_cfg);
  credit_cfg[23:16] = 8'd255;
  die_a.apb.apb_write(CD_CRD_CFG, credit_cfg);
  die_a.apb.apb_read(CD_RTX_CFG, retry_cfg);
  bound_gap = longint'(retry_cfg[15:0]);
  // An ACK or a few freed rows are due after the coalescing time, then held
  bound_owed = longint'(retry_cfg[23:16]) + CONTROL_HOLD + TURNAROUND;
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  wait_lclk(200);
  flit_logs_on();
  trainings_ab = lane_ab.mon.trainings;
  trainings_ba = lane_ba.mon.trainings;

  fork
    watch_control_delays();
    begin
      // W stall: a 64-beat write whose W beats stop after 20, inside its second segment. The
      // manager keeps WVALID low while disabled, so the beat counted at a falling edge is the
      // last one taken.
      die_a.axi.axi_write(8'd5, REGION_STREAM + 48'h4_0000, 63, 6, BURST_INCR);
      while (w_beats < STALL_BEATS && waited < 4000) begin
        @(negedge lclk);
        waited++;
        if (die_a.s_axi_wvalid === 1'b1 && die_a.s_axi_wready === 1'b1) begin
          w_beats++;
          if (w_beats == STALL_BEATS) die_a.axi.enable = 0;
        end
      end
      if (w_beats < STALL_BEATS) tb_error($sformatf("only %0d W beats taken before the stall", w_beats));
      stall_window_open(0);
      tb_note($sformatf("A's W beats stall after %0d for %0d cycles", w_beats, STALL_CYCLES));
      stall_reverse_stream();
      for (int c = 0; c < STALL_CYCLES; c++) begin
        @(negedge lclk);
        if (c == STALL_RAW_START) stall_reverse_raw();
        if (die_a.s_axi_wvalid === 1'b1 && die_a.s_axi_wready === 1'b1) w_beats++;
      end
      stall_window = -1;
      if (w_beats != STALL_BEATS)
        tb_error($sformatf("%0d W beats taken during the stall, expected none", w_beats - STALL_BEATS));
      die_a.flit_sink.ready_pct = 100;
      die_a.axi.enable = 1;
      drain(DRAIN_CYCLES, ok);
      wait_lclk(200);

      // Stream stall: a 4 KiB packet whose TVALID drops after 20 beats
      stream_base = int'(die_a.stream_src.beats_sent);
      die_a.stream_src.pause_after_beat = stream_base + STALL_BEATS;
      die_a.stream_src.pause_cycles = STALL_CYCLES;
      die_a.stream_src.stream_send(8'd6, 8'd7, 8'd8, 4096);
      waited = 0;
      while (int'(die_a.stream_src.beats_sent) < stream_base + STALL_BEATS && waited < 4000) begin
        @(negedge lclk);
        waited++;
      end
      stall_window_open(1);
      tb_note($sformatf("A's TVALID drops after beat %0d for %0d cycles", STALL_BEATS, STALL_CYCLES));
      stall_reverse_stream();
      wait_lclk(STALL_RAW_START);
      stall_reverse_raw();
      wait_lclk(STALL_CYCLES - STALL_RAW_START - 8);
      stall_window = -1;
      if (int'(die_a.stream_src.beats_sent) != stream_base + STALL_BEATS)
        tb_error($sformatf("A's stream sent %0d beats by the end of the stall, expected %0d",
                           int'(die_a.stream_src.beats_sent) - stream_base, STALL_BEATS));
      die_a.flit_sink.ready_pct = 100;
      drain(DRAIN_CYCLES, ok);
      wait_lclk(500);
    end
  join_any
  disable fork;
  die_a.stream_src.pause_after_beat = -1;

  // Results
  for (int w = 0; w < 3; w++)
    $display("RESULT source_stall %s ack_max=%0d at=%0d acks=%0d credit_max=%0d at=%0d rows=%0d answer_max=%0d at=%0d answers=%0d b_no_ack_progress_max=%0d at=%0d a_data_flits=%0d a_control_flits=%0d b_data_flits=%0d b_starved_flits=%0d",
             names[w], stall_stats[w].ack_max, stall_stats[w].ack_at, stall_stats[w].acks,
             stall_stats[w].credit_max, stall_stats[w].credit_at, stall_stats[w].credits,
             stall_stats[w].answer_max, stall_stats[w].answer_at, stall_stats[w].answers,
             stall_stats[w].gap_max, stall_stats[w].gap_at, stall_stats[w].a_data_flits,
             stall_stats[w].a_control_flits, stall_stats[w].b_data_flits,
             stall_stats[w].b_starved_flits);
  $display("RESULT source_stall loan class=%s rows=%0d delay=%0d at=%0d",
           loan_class >= 0 ? CLASS_NAMES[loan_class] : "none", loan_rows, loan_delay, loan_at);
  $display("RESULT source_stall bounds ack=%0d credit=%0d answer=%0d loan=%0d b_no_ack_progress=%0d",
           bound_owed, bound_owed, bound_answer, bound_loan, bound_gap);

  // Scoreboards and counters
  check_retry_counters(a, b);
  if (a.timeouts != 0 || b.timeouts != 0 || a.replays != 0 || b.replays != 0 ||
      a.retrains != 0 || b.retrains != 0 || a.naks_tx != 0 || b.naks_tx != 0)
    tb_error($sformatf("timeouts %0d/%0d, replays %0d/%0d, retrains %0d/%0d, NAKs %0d/%0d on A/B, expected none",
                       a.timeouts, b.timeouts, a.replays, b.replays, a.retrains, b.retrains,
                       a.naks_tx, b.naks_tx));
  if (lane_ab.mon.replays != 0 || lane_ba.mon.replays != 0 ||
      lane_ab.mon.trainings != trainings_ab || lane_ba.mon.trainings != trainings_ba)
    tb_error("the lane monitors saw a replay or a training after bring-up");
  if (axi_ab.writes_checked - writes_ab != 1)
    tb_error($sformatf("%0d of 1 stalled write checked", axi_ab.writes_checked - writes_ab));
  if (stream_ab.beats_checked - beats_ab != 64)
    tb_error($sformatf("%0d of 64 stalled stream beats checked", stream_ab.beats_checked - beats_ab));
  if (stream_ba.beats_checked - beats_ba != 2 * STALL_PACKETS * 64)
    tb_error($sformatf("%0d of %0d stream beats from B checked", stream_ba.beats_checked - beats_ba,
                       2 * STALL_PACKETS * 64));
  if (flit_ba.flits_checked - raw_ba != 2 * STALL_RAW_FLITS)
    tb_error($sformatf("%0d of %0d raw flits from B checked", flit_ba.flits_checked - raw_ba,
                       2 * STALL_RAW_FLITS));

  // The case must be reached in both stalls
  for (int w = 0; w < 2; w++) begin
    if (stall_stats[w].acks < 50 || stall_stats[w].credits < 50 ||
        stall_stats[w].a_control_flits < 10)
      tb_error($sformatf("case not reached in the %s: %0d ACKs, %0d credit rows, %0d control flits from A",
                         names[w], stall_stats[w].acks, stall_stats[w].credits,
                         stall_stats[w].a_control_flits));
  end
  if (stall_stats[0].a_data_flits != 0)
    tb_error($sformatf("case not reached: A sent %0d data flits during the W stall",
                       stall_stats[0].a_data_flits));
  if (stall_stats[0].answers + stall_stats[1].answers == 0)
    tb_error("case not reached: B never sent a starved flag during a stall");
  if (loan_delay < 0) tb_error("case not reached: no loan followed B's first starved flag");

  // Bounds
  for (int w = 0; w < 3; w++) begin
    if (stall_stats[w].ack_max > bound_owed)
      tb_error($sformatf("%s: B's flit arrived at A's pins and was ACKed %0d cycles later at cycle %0d, bound %0d",
                         names[w], stall_stats[w].ack_max, stall_stats[w].ack_at, bound_owed));
    if (stall_stats[w].credit_max > bound_owed)
      tb_error($sformatf("%s: an ST row freed at A's m_axis was granted %0d cycles later at cycle %0d, bound %0d",
                         names[w], stall_stats[w].credit_max, stall_stats[w].credit_at, bound_owed));
    if (stall_stats[w].answer_max > bound_answer)
      tb_error($sformatf("%s: a starved flag from B was answered %0d cycles later at cycle %0d, bound %0d",
                         names[w], stall_stats[w].answer_max, stall_stats[w].answer_at, bound_answer));
    if (stall_stats[w].gap_max >= bound_gap)
      tb_error($sformatf("%s: B went %0d cycles without ACK progress to cycle %0d, replay timer %0d",
                         names[w], stall_stats[w].gap_max, stall_stats[w].gap_at, bound_gap));
  end
  if (loan_delay > bound_loan)
    tb_error($sformatf("the loan after B's first starved flag left A %0d cycles later at cycle %0d, bound %0d",
                       loan_delay, loan_at, bound_loan));
  check_starved_answers("source_stall", 0, 0);
  check_starved_answers("source_stall", 1, 0);
  lane_ab.mon.keep_log = 0;
  lane_ba.mon.keep_log = 0;
endtask
