// Remote access across a partner reset, idle lanes outside the map, stream flush, counters across retrains

localparam logic [5:0] SB_ACK = 6'h02;
localparam logic [5:0] SB_REG_RD = 6'h0D;
localparam logic [5:0] SB_REG_WR = 6'h0E;
localparam logic [5:0] SB_REG_RESP = 6'h0F;
localparam logic [31:0] RMT_GO = 32'h8000_0000;
localparam logic [31:0] RMT_WRITE = 32'h0001_0000;
localparam int RMT_ERR_BIT = 30;

// Remote access and a reset of the partner's auxiliary domain

function automatic logic [31:0] reg_reset_value(logic [11:0] address);
  build_reg_map();
  foreach (reg_map[i]) if (reg_map[i].address == address) return reg_map[i].reset;
  tb_error($sformatf("register map has no entry at 0x%03h", address));
  return 32'h0;
endfunction

// First frame from B at or after log index `first` with this opcode, and for an ACK with this
// acknowledged opcode; -1 if none has ended yet
function automatic int b_frame(int first, logic [5:0] opcode, logic [5:0] acked = 6'h00);
  for (int i = first; i < sb_ba.frames.size(); i++)
    if (sb_ba.frames[i].opcode == opcode && (opcode != SB_ACK || sb_ba.frames[i].payload[5:0] == acked))
      return i;
  return -1;
endfunction

function automatic string access_kind(bit write);
  if (write) return "write";
  return "read";
endfunction

function automatic int a_frames(int first, logic [5:0] opcode);
  int count = 0;
  for (int i = first; i < sb_ab.frames.size(); i++) if (sb_ab.frames[i].opcode == opcode) count++;
  return count;
endfunction

task automatic wait_aclk_b_until_frame(input int first, input logic [5:0] opcode,
                                       input logic [5:0] acked, input int max_cycles,
                                       output bit seen);
  int waited = 0;
  while (b_frame(first, opcode, acked) < 0 && waited < max_cycles) begin
    @(posedge aclk_b);
    waited++;
  end
  seen = b_frame(first, opcode, acked) >= 0;
endtask

// Wait on B's aclk until a frame has `bits` bits out on one of the two wires
task automatic wait_aclk_b_until_sending(input bit from_b, input logic [5:0] opcode,
                                         input int bits, input int max_cycles, output bit seen);
  int waited = 0;
  seen = 0;
  while (waited < max_cycles) begin
    if (from_b ? sb_ba.sending(opcode, bits) : sb_ab.sending(opcode, bits)) begin
      seen = 1;
      return;
    end
    @(posedge aclk_b);
    waited++;
  end
endtask

// Training and earlier accesses leave frames on the sideband for a while, and a reset placed
// by an ACK must see only the ACK of our own request
task automatic wait_sideband_quiet();
  while ($realtime - sb_ab.last_rise < 2000.0 || $realtime - sb_ba.last_rise < 2000.0)
    @(posedge aclk_b);
endtask

// Auxiliary reset of die B alone, held for 16 to 31 of its aclk cycles
task automatic reset_b_aux();
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  lane_ba.mon.allow_cut = 1;
  set_loss(1);
  #0.3;
  assert_reset(1, 1);
  repeat (16 + $urandom % 16) @(posedge aclk_b);
  #0.3;
  release_reset(1, 1);
endtask

task automatic poll_remote_done(input int max_cycles, output logic [31:0] control);
  longint unsigned start = lclk_cycle;
  do read_reg(0, CD_RMT_CTRL, control);
  while (control[31] && lclk_cycle - start < longint'(max_cycles));
endtask

// One access from A, with B's reset placed by the sideband frames:
//   read after the ACK:   in the quiet time between B's ACK and its REG_RESP
//   write after the ACK:  inside B's REG_RESP, after 6 to 63 of its bits
//   read before the ACK:  inside A's REG_RD
//   write before the ACK: inside B's ACK, which then never ends
task automatic remote_reset_case(input bit write, input bit after_ack, output bit ok);
  logic [11:0] address = write ? CD_IRQ_EN : CD_WPOL_CFG;
  logic [5:0] request = write ? SB_REG_WR : SB_REG_RD;
  logic [31:0] data = 32'(1 + $urandom % 255);
  logic [31:0] control;
  logic [31:0] value;
  logic [31:0] expected;
  int b_first = sb_ba.frames.size();
  int a_first = sb_ab.frames.size();
  int bits = 6 + $urandom % 58;
  int unsigned errors_before = error_count;
  int waited = 0;
  string where;
  bit seen;

  ok = 0;
  // B holds a value that its reset must clear
  if (!write) write_reg(1, address, reg_reset_value(address) ^ 32'(1 + $urandom % 32'hFFFE));
  wait_sideband_quiet();

  if (write) write_reg(0, CD_RMT_WDATA, data);
  write_reg(0, CD_RMT_CTRL, RMT_GO | (write ? RMT_WRITE : 32'h0) | 32'(address));

  if (after_ack) begin
    wait_aclk_b_until_frame(b_first, SB_ACK, request, 4000, seen);
    if (!seen) begin
      tb_error($sformatf("die B never acknowledged the remote %s", access_kind(write)));
      return;
    end
    if (write) begin
      wait_aclk_b_until_sending(1, SB_REG_RESP, bits, 4000, seen);
      where = $sformatf("after %0d bits of B's REG_RESP", bits);
    end else begin
      // Quiet time after a frame is at least 32 bit times, so REG_RESP cannot have begun
      repeat (8 + $urandom % 100) @(posedge aclk_b);
      where = "between B's ACK and its REG_RESP";
    end
  end else if (write) begin
    while (a_frames(a_first, request) == 0 && waited < 4000) begin
      @(posedge aclk_b);
      waited++;
    end
    wait_aclk_b_until_sending(1, SB_ACK, bits, 4000, seen);
    where = $sformatf("after %0d bits of B's ACK", bits);
  end else begin
    wait_aclk_b_until_sending(0, request, bits, 4000, seen);
    where = $sformatf("after %0d bits of A's REG_RD", bits);
  end
  if (!seen) begin
    tb_error($sformatf("no place for B's reset %s", where));
    return;
  end
  if (b_frame(b_first, SB_REG_RESP) >= 0 || (b_frame(b_first, SB_ACK, request) >= 0) != after_ack) begin
    tb_error($sformatf("sideband frames out of the expected order, B's reset %s not placed", where));
    return;
  end
  tb_note($sformatf("die B auxiliary reset %s", where));
  reset_b_aux();

  // B's registers are back at their reset values
  read_reg(1, address, value);
  if (value !== reg_reset_value(address))
    tb_error($sformatf("die B 0x%03h reads %h after its auxiliary reset", address, value));

  poll_remote_done(after_ack ? 20000 : 40000, control);
  $display("RESULT reg_remote_reset %s %s reset=%s CD_RMT_CTRL=%h requests_sent=%0d",
           access_kind(write), after_ack ? "after_ack " : "before_ack", where, control,
           a_frames(a_first, request));
  if (control[31]) begin
    tb_error($sformatf("remote %s still BUSY (CD_RMT_CTRL %h) after B's reset %s",
                       access_kind(write), control, where));
    return;
  end
  ok = error_count == errors_before;
  if (control[11:0] !== address || control[16] !== write)
    tb_error($sformatf("CD_RMT_CTRL reads %h after an access to 0x%03h", control, address));

  if (after_ack) begin
    if (!control[RMT_ERR_BIT])
      tb_error($sformatf("remote %s cut by B's reset %s ended without ERR (CD_RMT_CTRL %h)",
                         access_kind(write), where, control));
    ok = error_count == errors_before;
    return;
  end

  // Reset before the ACK: the request goes again and B answers from its reset registers
  read_reg(0, CD_RMT_RDATA, value);
  expected = write ? 32'h0 : reg_reset_value(address);
  if (control[RMT_ERR_BIT] || value !== expected)
    tb_error($sformatf("remote %s after B's reset %s: ERR %0d RDATA %h, expected ERR 0 RDATA %h",
                       access_kind(write), where, control[RMT_ERR_BIT], value, expected));
  if (a_frames(a_first, request) < 2)
    tb_error($sformatf("die A sent its request %0d times, expected again after B's RESET",
                       a_frames(a_first, request)));
  if (write) begin
    read_reg(1, address, value);
    if (value !== data)
      tb_error($sformatf("die B CD_IRQ_EN reads %h after the remote write of %h", value, data));
    write_reg(1, address, 32'h0);
  end
endtask

// After the link loss of B's reset, train again and make a fresh access
task automatic remote_after_retrain(input bit write);
  logic [11:0] address = write ? CD_IRQ_EN : CD_WPOL_CFG;
  logic [31:0] data = 32'(1 + $urandom % 255);
  logic [31:0] value;
  logic [31:0] local_value;
  logic [31:0] status;
  longint unsigned start = lclk_cycle;
  bit error;
  bit ok;

  do read_reg(0, CD_LINK_STS, status);
  while (status[3:1] != CD_LST_DOWN && lclk_cycle - start < 20000);
  if (status[3:1] != CD_LST_DOWN) tb_error("die A not DOWN after B's auxiliary reset");
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  lane_ba.mon.allow_cut = 0;
  wait_lclk(2000);
  set_loss(0);

  remote_access(0, address, write, data, value, error);
  read_reg(1, address, local_value);
  if (write) begin
    $display("RESULT reg_remote_reset retrained write ERR=%0d RDATA=%h B_CD_IRQ_EN=%h", error,
             value, local_value);
    if (error || value !== 32'h0 || local_value !== data)
      tb_error($sformatf("remote write after the retrain: ERR %0d RDATA %h, B's CD_IRQ_EN %h, expected %h",
                         error, value, local_value, data));
    write_reg(1, address, 32'h0);
  end else begin
    $display("RESULT reg_remote_reset retrained read ERR=%0d RDATA=%h", error, value);
    if (error || value !== local_value || value !== reg_reset_value(address))
      tb_error($sformatf("remote read after the retrain: ERR %0d RDATA %h, B reads %h, reset value %h",
                         error, value, local_value, reg_reset_value(address)));
  end
endtask

task automatic test_reg_remote_reset();
  bit write = $test$plusargs("RMT_WRITE");
  bit ok;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;

  // The first reset takes the link down, so the second case runs on the sideband alone
  remote_reset_case(write, 0, ok);
  remote_reset_case(write, 1, ok);

  // A hung access stays hung, so the rest would only repeat the error
  if (!ok) return;
  remote_after_retrain(write);
  random_axi(1, 6, REGION_BASIC, 1 << 16, 50, 15);
  random_axi(0, 6, REGION_BASIC, 1 << 16, 50, 15);
  drain(DRAIN_CYCLES, ok);
  expect_no_slverr("reg_remote_reset");
endtask

// Power requests of the transmit lanes outside the lane map

task automatic lane_idle_case(input logic [31:0] config_a, input logic [31:0] config_b,
                              input int width_code, input string label);
  int width = width_code == 0 ? 16 : width_code == 1 ? 8 : 4;
  int wrong[2][18];
  longint unsigned first_wrong[2][18];
  logic [1:0] seen_request[2][18];
  logic [31:0] status;
  bit ok;

  prepare_case();
  reset_both();
  die_a.apb.apb_write(CD_LINK_CFG, config_a | fec_config(0));
  die_b.apb.apb_write(CD_LINK_CFG, config_b | AUTO_TRAIN | fec_config(1));
  die_a.apb.apb_write(CD_LINK_CTRL, TRAIN);
  expect_both_active(TRAIN_CYCLES, label, ok);
  if (!ok) return;
  clear_standby_enable();
  wait_lclk(100);

  // No lane failed, so logical lane l goes on physical lane l
  for (int l = 0; l < width; l++)
    if (lane_ab.mon.logical_to_physical[l] != l || lane_ba.mon.logical_to_physical[l] != l)
      tb_error($sformatf("%s: logical lane %0d on transmit lanes %0d (A) and %0d (B)", label, l,
                         lane_ab.mon.logical_to_physical[l], lane_ba.mon.logical_to_physical[l]));

  foreach (wrong[d, p]) wrong[d][p] = 0;
  repeat (500) begin
    @(posedge lclk);
    for (int d = 0; d < 2; d++)
      for (int p = 0; p < 18; p++) begin
        logic [1:0] request = d ? b_pwr_req[2*p+:2] : a_pwr_req[2*p+:2];
        if (request !== (p < width ? 2'd0 : 2'd1)) begin
          if (wrong[d][p] == 0) begin
            first_wrong[d][p] = lclk_cycle;
            seen_request[d][p] = request;
          end
          wrong[d][p]++;
        end
      end
  end

  for (int d = 0; d < 2; d++) begin
    string lanes = "";
    int first = -1;
    for (int p = 0; p < 18; p++)
      if (wrong[d][p] != 0) begin
        lanes = {lanes, $sformatf(" %0d", p)};
        if (first < 0) first = p;
      end
    $display("RESULT lane_idle_power %s die=%s width=x%0d lanes_wrong=%s", label, d ? "B" : "A",
             width, lanes == "" ? " none" : lanes);
    if (first >= 0)
      tb_error($sformatf("%s: die %s transmit lanes%s request the wrong power state, lane %0d P%0d from cycle %0d for %0d of 500 cycles, expected P%0d",
                         label, d ? "B" : "A", lanes, first, seen_request[d][first],
                         first_wrong[d][first], wrong[d][first], first < width ? 0 : 1));
  end

  // Still ACTIVE and awake at the trained width, and traffic passes
  for (int d = 0; d < 2; d++) begin
    read_reg(d, CD_LINK_STS, status);
    check_link_status(d ? "B" : "A", status, width_code, 0);
    if (status[9:8] !== CD_PST_ACTIVE)
      tb_error($sformatf("%s: die %s power state %0d with STANDBY_EN clear", label, d ? "B" : "A",
                         status[9:8]));
  end
  if (lane_ab.mon.width != width || lane_ba.mon.width != width)
    tb_error($sformatf("%s: lane monitors at x%0d and x%0d, expected x%0d", label,
                       lane_ab.mon.width, lane_ba.mon.width, width));
  start_mixed_traffic(6, 1, 2);
  drain(DRAIN_CYCLES, ok);
endtask

task automatic test_lane_idle_power();
  bit x8_on_b = 1'($urandom % 2);
  lane_idle_case(x8_on_b ? SPARE_EN : WIDTH_X8 | SPARE_EN, x8_on_b ? WIDTH_X8 | SPARE_EN : SPARE_EN,
                 1, x8_on_b ? "x8 limit on B" : "x8 limit on A");
  lane_idle_case(x8_on_b ? WIDTH_X4 | SPARE_EN : SPARE_EN, x8_on_b ? SPARE_EN : WIDTH_X4 | SPARE_EN,
                 2, x8_on_b ? "x4 limit on A" : "x4 limit on B");
  lane_idle_case(SPARE_EN, SPARE_EN, 0, "x16 with repair lanes");
  expect_no_slverr("lane_idle_power");
endtask

// Stream segments against the flush time, decoded at A's lanes

localparam logic [31:0] WRR_STREAM_LOW = 32'h000F_F1FF;

// ST headers of one TID sent by A from header index `first` on, in order, with the cycle in
// which the flit holding each one started on A's lanes
function automatic void tid_headers(input logic [7:0] id, input int first,
                                   output logic [127:0] headers[$],
                                   output longint unsigned starts[$]);
  headers.delete();
  starts.delete();
  for (int i = first; i < lane_ab.mon.stream_message_headers.size(); i++)
    if (lane_ab.mon.stream_message_headers[i][15:8] == id) begin
      headers.push_back(lane_ab.mon.stream_message_headers[i]);
      starts.push_back(lane_ab.mon.stream_message_start[i]);
    end
endfunction

function automatic int header_beats(logic [127:0] header);
  return int'(header[35:32]) + 1;
endfunction

// Case a: single beats of TID 3 with 38 to 70 quiet cycles, behind writes and raw flits
task automatic stream_flush_quiet(input int flush, output bit ok);
  int first_header = lane_ab.mon.stream_message_headers.size();
  int first_beat = die_a.stream_src.offered_cycle.size();
  int beats = 40 + $urandom % 20;
  logic [127:0] headers[$];
  longint unsigned starts[$];
  int seen = 0;
  int beat;
  int joined = 0;
  int writes = 0;
  int longest_quiet = 0;

  die_a.stream_src.gap_min = 38;
  die_a.stream_src.gap_max = 70;
  die_a.stream_src.stream_send(8'd3, 8'd7, 8'h3C, 64 * beats);
  while (!die_a.stream_src.idle()) begin
    if (die_a.axi.writes_queued - die_a.axi.writes_done < 8) begin
      die_a.axi.axi_write(8'(writes % 8), REGION_RANDOM + 48'((writes % 1024) * 1024),
                          $urandom % 16, 6, BURST_INCR);
      writes++;
    end
    if (die_a.flit_src.beat_queue.size() < 8) die_a.flit_src.flit_send(2);
    wait_lclk(1);
  end
  die_a.stream_src.gap_max = 0;
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;

  tid_headers(8'd3, first_header, headers, starts);
  foreach (headers[s]) seen += header_beats(headers[s]);
  if (seen != beats)
    tb_error($sformatf("case a: TID 3 segments at A's lanes hold %0d beats, A sent %0d", seen, beats));
  beat = first_beat;
  foreach (headers[s]) begin
    for (int k = 1; k < header_beats(headers[s]) && beat + k < die_a.stream_src.offered_cycle.size(); k++) begin
      longint quiet = longint'(die_a.stream_src.offered_cycle[beat+k]) -
          longint'(die_a.stream_src.taken_cycle[beat+k-1]) - 1;
      if (quiet > longint'(flush)) begin
        joined++;
        if (quiet > longint'(longest_quiet)) longest_quiet = int'(quiet);
        if (joined <= 4)
          tb_error($sformatf("case a: TID 3 segment of %0d beats sent at cycle %0d holds beats %0d and %0d, offered after %0d quiet cycles (ST_FLUSH %0d)",
                             header_beats(headers[s]), starts[s], beat + k - 1 - first_beat,
                             beat + k - first_beat, quiet, flush));
      end
    end
    beat += header_beats(headers[s]);
  end
  $display("RESULT stream_flush quiet beats=%0d segments=%0d joined_across_flush=%0d longest_quiet_joined=%0d writes=%0d st_flush=%0d",
           beats, headers.size(), joined, longest_quiet, writes, flush);
endtask

// Case b: long packets of TID 0 at full rate while A's data flits are damaged and replayed
task automatic stream_flush_replay(output bit ok);
  int first_header = lane_ab.mon.stream_message_headers.size();
  int replays = lane_ab.mon.replays;
  int packet_beats[$];
  logic [127:0] headers[$];
  longint unsigned starts[$];
  int index = 0;
  int short_segments = 0;
  bit damaging = 1;

  for (int p = 0; p < 3; p++) begin
    packet_beats.push_back(200 + $urandom % 201);
    die_a.stream_src.stream_send(8'd0, 8'd2, 8'h5A, 64 * packet_beats[p]);
  end
  fork
    while (damaging) begin
      wait_lclk(200 + $urandom % 301);
      lane_ab.mon.corrupt_kind = 1;
    end
    begin
      drain(DRAIN_CYCLES, ok);
      damaging = 0;
    end
  join
  lane_ab.mon.corrupt_kind = 0;
  if (!ok) return;
  if (lane_ab.mon.replays == replays) tb_error("case b: no A->B replay while the packets were sent");

  tid_headers(8'd0, first_header, headers, starts);
  foreach (packet_beats[p]) begin
    int left = packet_beats[p];
    while (left > 0 && index < headers.size()) begin
      int size = header_beats(headers[index]);
      bit last = headers[index][37];
      if (last != (size == left))
        tb_error($sformatf("case b: packet %0d segment of %0d beats sent at cycle %0d with %0d left has TLAST %0d",
                           p, size, starts[index], left, last));
      else if (!last && size != 16) begin
        short_segments++;
        if (short_segments <= 4)
          tb_error($sformatf("case b: packet %0d has a segment of %0d beats without TLAST sent at cycle %0d, %0d beats still to come",
                             p, size, starts[index], left - size));
      end
      left -= size;
      index++;
    end
    if (left != 0) tb_error($sformatf("case b: packet %0d: %0d beats not found at A's lanes", p, left));
  end
  $display("RESULT stream_flush replay packets=%0d/%0d/%0d segments=%0d short=%0d replays=%0d",
           packet_beats[0], packet_beats[1], packet_beats[2], headers.size(), short_segments,
           lane_ab.mon.replays - replays);
endtask

task automatic test_stream_flush();
  logic [31:0] credit_cfg;
  bit ok;
  reset_both();
  die_a.apb.apb_write(CD_WRR, WRR_STREAM_LOW);
  die_a.apb.apb_read(CD_CRD_CFG, credit_cfg);
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  die_a.stream_src.log_beats = 1;
  stream_flush_quiet(int'(credit_cfg[23:16]), ok);
  if (!ok) return;
  stream_flush_replay(ok);
  expect_no_slverr("stream_flush");
endtask

// Transmit counters against A's and B's lanes across retrains

bit feeding = 0;

task automatic feed_traffic();
  while (feeding) begin
    for (int d = 0; d < 2; d++) begin
      if (d ? die_b.axi.writes_queued + die_b.axi.reads_queued - die_b.axi.writes_done -
              die_b.axi.reads_done < 6
            : die_a.axi.writes_queued + die_a.axi.reads_queued - die_a.axi.writes_done -
              die_a.axi.reads_done < 6)
        random_axi(!d, 2, REGION_RANDOM + (d ? 48'h100_0000 : 48'h0), 1 << 20, 40, 15);
      if ((d ? die_b.stream_src.beat_queue.size() : die_a.stream_src.beat_queue.size()) < 16) begin
        if (d) die_b.stream_src.stream_send(8'($urandom % 3), 8'd5, 8'd0, 64 + $urandom % 2048);
        else die_a.stream_src.stream_send(8'($urandom % 3), 8'd4, 8'd0, 64 + $urandom % 2048);
      end
      if ((d ? die_b.flit_src.beat_queue.size() : die_a.flit_src.beat_queue.size()) < 8) begin
        if (d) die_b.flit_src.flit_send(1);
        else die_a.flit_src.flit_send(1);
      end
    end
    wait_lclk(20);
  end
endtask

function automatic void random_rates();
  int choices[4] = '{0, 10, 30, 60};
  die_a.axi.valid_gap_pct = choices[$urandom % 4];
  die_b.axi.valid_gap_pct = choices[$urandom % 4];
  die_a.stream_src.valid_gap_pct = choices[$urandom % 4];
  die_b.stream_src.valid_gap_pct = choices[$urandom % 4];
  die_a.flit_src.valid_gap_pct = choices[$urandom % 4];
  die_b.flit_src.valid_gap_pct = choices[$urandom % 4];
  die_a.stream_sink.tready_pct = 100 - choices[$urandom % 3];
  die_b.stream_sink.tready_pct = 100 - choices[$urandom % 3];
  $display("RESULT tx_flits_retrain gap_pct axi=%0d/%0d stream=%0d/%0d raw=%0d/%0d tready_pct=%0d/%0d",
           die_a.axi.valid_gap_pct, die_b.axi.valid_gap_pct, die_a.stream_src.valid_gap_pct,
           die_b.stream_src.valid_gap_pct, die_a.flit_src.valid_gap_pct,
           die_b.flit_src.valid_gap_pct, die_a.stream_sink.tready_pct,
           die_b.stream_sink.tready_pct);
endfunction

task automatic test_tx_flits_retrain();
  int retrains = 2 + $urandom % 3;
  int cut_expected = -1;
  bit ok;
  logic [31:0] value;
  void'($value$plusargs("CUT=%d", cut_expected));
  reset_both();
  bring_up(link_config(), ok);
  if (!ok) return;
  random_rates();

  // A few flit errors, so NAKs go both ways as well
  lane_ab.mon.fer = 2.0e-3;
  lane_ba.mon.fer = 2.0e-3;
  feeding = 1;
  fork
    feed_traffic();
    begin
      for (int r = 0; r < retrains; r++) begin
        bit on_b = 1'($urandom % 2);
        int unsigned trainings = lane_ab.mon.trainings;
        int waited = 0;
        wait_lclk(600 + $urandom % 2000);
        tb_note($sformatf("RETRAIN written on die %s", on_b ? "B" : "A"));
        write_reg(on_b, CD_LINK_CTRL, RETRAIN);
        while (lane_ab.mon.trainings == trainings && waited < TRAIN_CYCLES) begin
          wait_lclk(1);
          waited++;
        end
        if (lane_ab.mon.trainings == trainings) tb_error("RETRAIN did not start a retrain");
        expect_both_active(TRAIN_CYCLES, "after RETRAIN", ok);
      end
      wait_lclk(1000);
      feeding = 0;
    end
  join
  lane_ab.mon.fer = 0.0;
  lane_ba.mon.fer = 0.0;
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;

  // Counters are read once both transmitters have gone quiet in STANDBY
  wait_lclk(2000);
  wait_standby(0, 4000, ok);
  wait_standby(1, 4000, ok);
  wait_lclk(200);
  $display("RESULT tx_flits_retrain retrains=%0d flits_cut=%0d/%0d replays=%0d/%0d naks=%0d/%0d",
           retrains, lane_ab.mon.flits_cut, lane_ba.mon.flits_cut, lane_ab.mon.replays,
           lane_ba.mon.replays, lane_ab.mon.naks, lane_ba.mon.naks);

  // +CUT=1 asks for cut flits at both dies, +CUT=0 for none at either
  if (cut_expected == 1 && (lane_ab.mon.flits_cut == 0 || lane_ba.mon.flits_cut == 0))
    tb_error($sformatf("case not reached: %0d and %0d flits cut at A and B, expected some at both",
                       lane_ab.mon.flits_cut, lane_ba.mon.flits_cut));
  if (cut_expected == 0 && (lane_ab.mon.flits_cut != 0 || lane_ba.mon.flits_cut != 0))
    tb_error($sformatf("case not reached: %0d and %0d flits cut at A and B, expected none",
                       lane_ab.mon.flits_cut, lane_ba.mon.flits_cut));

  for (int d = 0; d < 2; d++) begin
    string die = d ? "B" : "A";
    read_reg(d, CD_TX_FLITS, value);
    compare_counter(die, "CD_TX_FLITS", value, d ? lane_ba.mon.data_flits : lane_ab.mon.data_flits);
    read_reg(d, CD_NAKS_TX, value);
    compare_counter(die, "CD_NAKS_TX", value, d ? lane_ba.mon.naks : lane_ab.mon.naks);
    for (int c = 0; c < 5; c++) begin
      read_reg(d, CD_TX_MSG0 + 12'(4 * c), value);
      compare_counter(die, $sformatf("CD_TX_MSG%0d", c), value, class_messages(d, c));
    end
    read_reg(d, CD_RETRAINS, value);
    compare_counter(die, "CD_RETRAINS", value, (d ? lane_ba.mon.trainings : lane_ab.mon.trainings) - 1);
  end
  expect_no_slverr("tx_flits_retrain");
endtask
