// Remote accesses of both dies across an auxiliary reset of either die

// Reset instants spread over the request, its ACK, the answer and its ACK
localparam int STALE_RESET_SPAN = 2000;
// A GO must end within this many aclk cycles of the reset, training frames going first included
localparam int STALE_GO_BOUND = 20000;
// A frame that ended this close to the reset may or may not have reached the partner
localparam int STALE_EDGE_CYCLES = 8;
localparam int STALE_ROUNDS = 8;
localparam int STALE_REGS = 3;

// Outcomes of an access the reference expects
localparam int OUTCOME_DONE = 0;
localparam int OUTCOME_ERR = 1;
localparam int OUTCOME_RETRY = 2;

// Reference copy of the three registers of each die that remote accesses read and write
logic [31:0] stale_model[2][STALE_REGS];
int stale_outcomes[3];
int stale_resets_in_flight;
int stale_slowest;

function automatic logic [11:0] stale_address(int index);
  case (index)
    0: return CD_WPOL_CFG;
    1: return CD_WPOL_THR;
    default: return CD_IRQ_EN;
  endcase
endfunction

function automatic logic [31:0] reg_write_mask(logic [11:0] address);
  build_reg_map();
  foreach (reg_map[i]) if (reg_map[i].address == address) return reg_map[i].writable;
  tb_error($sformatf("register map has no entry at 0x%03h", address));
  return 32'h0;
endfunction

function automatic string outcome_name(int outcome);
  case (outcome)
    OUTCOME_DONE: return "answered before the reset";
    OUTCOME_ERR: return "ERR";
    default: return "sent again";
  endcase
endfunction

// Frame log of the wire a die transmits on
function automatic int wire_frames(bit from_b);
  return from_b ? sb_ba.frames.size() : sb_ab.frames.size();
endfunction

// First frame from a die at or after log index `first` with this opcode (and for an ACK, this
// acknowledged opcode), or -1
function automatic int wire_find(bit from_b, int first, logic [5:0] opcode, logic [5:0] acked);
  for (int i = first; i < wire_frames(from_b); i++) begin
    logic [5:0] seen = from_b ? sb_ba.frames[i].opcode : sb_ab.frames[i].opcode;
    logic [47:0] payload = from_b ? sb_ba.frames[i].payload : sb_ab.frames[i].payload;
    if (seen == opcode && (opcode != SB_ACK || payload[5:0] == acked)) return i;
  end
  return -1;
endfunction

// Time the last bit of a logged frame went out
function automatic realtime wire_frame_end(bit from_b, int index);
  return (from_b ? sb_ba.frames[index].start_time : sb_ab.frames[index].start_time) + FRAME_NS;
endfunction

// New random contents for both dies' registers, every value nonzero, unlike its reset value and
// unlike every other value of the same die, so any answer names the register it came from
task automatic stale_load_registers();
  logic [31:0] value;
  logic [31:0] taken[$];
  for (int d = 0; d < 2; d++) begin
    taken.delete();
    for (int r = 0; r < STALE_REGS; r++) begin
      logic [11:0] address = stale_address(r);
      bit clash;
      do begin
        value = $urandom & reg_write_mask(address);
        clash = value == 32'h0 || value == reg_reset_value(address);
        foreach (taken[t]) if (taken[t] == value) clash = 1;
        for (int x = 0; x < STALE_REGS; x++)
          if (value == reg_reset_value(stale_address(x))) clash = 1;
      end while (clash);
      taken.push_back(value);
      stale_model[d][r] = value;
      write_reg(d, address, value);
    end
  end
endtask

task automatic stale_go(input bit on_b, input int index, input bit write, input logic [31:0] data);
  if (write) write_reg(on_b, CD_RMT_WDATA, data);
  write_reg(on_b, CD_RMT_CTRL, RMT_GO | (write ? RMT_WRITE : 32'h0) | 32'(stale_address(index)));
endtask

// Poll a die's CD_RMT_CTRL until GO clears, at most STALE_GO_BOUND aclk cycles from `start`
task automatic stale_wait_done(input bit on_b, input realtime start, output logic [31:0] control,
                               output logic [31:0] value, output int cycles);
  do read_reg(on_b, CD_RMT_CTRL, control);
  while (control[31] && ($realtime - start) < STALE_GO_BOUND * ACLK_NS);
  cycles = int'(($realtime - start) / ACLK_NS);
  if (cycles > stale_slowest) stale_slowest = cycles;
  read_reg(on_b, CD_RMT_RDATA, value);
endtask

// Auxiliary reset of one die, held for 16 to 31 of its aclk cycles
task automatic stale_reset(input bit on_b);
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  if (on_b) lane_ba.mon.allow_cut = 1;
  else lane_ab.mon.allow_cut = 1;
  set_loss(1);
  assert_reset(on_b, 1);
  repeat (16 + $urandom % 16) @(posedge aclk_b);
  #0.3;
  release_reset(on_b, 1);
endtask

// The reset die's first access after its reset, which no answer owed from before may complete
task automatic stale_fresh(input string round, input bit on_b, input int index, input bit write,
                           input logic [31:0] stale, input bit stale_known, output bit finished);
  bit partner = !on_b;
  logic [31:0] data = 32'h0;
  logic [31:0] control;
  logic [31:0] value;
  logic [31:0] expected;
  logic [31:0] local_value;
  realtime start;
  int cycles;
  string what = $sformatf("%s: die %s %s of 0x%03h after its reset", round, die_name(on_b),
                          access_kind(write), stale_address(index));

  if (write)
    do data = $urandom & reg_write_mask(stale_address(index));
    while (data == 32'h0 || data == stale_model[partner][index]);
  start = $realtime;
  stale_go(on_b, index, write, data);
  stale_wait_done(on_b, start, control, value, cycles);
  expected = write ? 32'h0 : stale_model[partner][index];
  $display("RESULT reg_resp_stale %s CD_RMT_CTRL=%h RDATA=%h expected=%h aclk=%0d", what, control,
           value, expected, cycles);
  finished = !control[31];
  if (control[31]) begin
    tb_error($sformatf("%s: still BUSY after %0d aclk cycles", what, cycles));
    return;
  end
  if (control[11:0] !== stale_address(index) || control[16] !== write)
    tb_error($sformatf("%s: CD_RMT_CTRL reads %h", what, control));
  if (control[RMT_ERR_BIT])
    tb_error($sformatf("%s: ended with ERR although die %s was not reset", what,
                       die_name(partner)));
  else if (stale_known && value === stale && stale !== expected)
    tb_error($sformatf("%s: RDATA %h is the answer owed for the access the reset cut, expected %h",
                       what, value, expected));
  else if (value !== expected)
    tb_error($sformatf("%s: RDATA %h, expected %h", what, value, expected));
  if (!write) return;

  // An early answer ends the write before the partner has carried it out
  read_reg(partner, stale_address(index), local_value);
  if (local_value !== data)
    tb_error($sformatf("%s: die %s's register reads %h as GO clears, written %h", what,
                       die_name(partner), local_value, data));
  stale_model[partner][index] = data;
  start = $realtime;
  stale_go(on_b, index, 0, 32'h0);
  stale_wait_done(on_b, start, control, value, cycles);
  $display("RESULT reg_resp_stale %s, read back CD_RMT_CTRL=%h RDATA=%h aclk=%0d", what, control,
           value, cycles);
  finished = !control[31];
  if (control[31])
    tb_error($sformatf("%s: read back still BUSY after %0d aclk cycles", what, cycles));
  else if (control[RMT_ERR_BIT] || value !== data)
    tb_error($sformatf("%s: read back ERR %0d RDATA %h, expected %h", what, control[RMT_ERR_BIT],
                       value, data));
endtask

// The surviving die's access against the reference outcome
task automatic stale_survivor(input string round, input bit on_b, input int index, input bit write,
                              input logic [31:0] data, input int outcome, input bit either,
                              input logic [31:0] old_value, input realtime start, output bit finished);
  logic [31:0] control;
  logic [31:0] value;
  logic [31:0] expected;
  int cycles;
  bit error_ok;
  bit answer_ok;
  string what = $sformatf("%s: die %s %s of 0x%03h, %s", round, die_name(on_b),
                          access_kind(write), stale_address(index), outcome_name(outcome));

  if (either) what = {what, " or the next outcome"};
  stale_wait_done(on_b, start, control, value, cycles);
  finished = !control[31];
  $display("RESULT reg_resp_stale %s CD_RMT_CTRL=%h RDATA=%h aclk=%0d", what, control, value,
           cycles);
  if (control[31]) begin
    tb_error($sformatf("%s: still BUSY after %0d aclk cycles", what, cycles));
    return;
  end
  if (control[11:0] !== stale_address(index) || control[16] !== write)
    tb_error($sformatf("%s: CD_RMT_CTRL reads %h", what, control));

  // An answer before the reset carries the old value, one after it the reset value
  if (outcome == OUTCOME_DONE) expected = write ? 32'h0 : old_value;
  else expected = write ? 32'h0 : reg_reset_value(stale_address(index));
  error_ok = outcome == OUTCOME_ERR || (either && outcome == OUTCOME_DONE);
  answer_ok = outcome != OUTCOME_ERR || either;

  if (control[RMT_ERR_BIT]) begin
    if (!error_ok) tb_error($sformatf("%s: ended with ERR", what));
  end else if (!answer_ok) begin
    tb_error($sformatf("%s: ended without ERR, RDATA %h", what, value));
  end else if (value !== expected) begin
    tb_error($sformatf("%s: RDATA %h, expected %h", what, value, expected));
  end

  // The reset cleared the partner's register, and only a write carried out after it stays
  if (write && !control[RMT_ERR_BIT] && outcome != OUTCOME_DONE)
    stale_model[!on_b][index] = data;
endtask

// One round: GO on one or both dies, then the auxiliary reset of `reset_b`'s die after a random
// delay, then the reset die's fresh access while the other die's access ends
task automatic stale_round(input int number, input bit reset_b, output bit alive);
  bit survivor = !reset_b;
  int mode = $urandom % 4;
  bit go[2];
  bit write[2];
  int index[2];
  logic [31:0] data[2];
  logic [31:0] old_value[2];
  int first_frame[2];
  realtime go_time[2];
  bit first_b = 1'($urandom % 2);
  int other_delay = $urandom % 400;
  int reset_delay = $urandom % STALE_RESET_SPAN;
  int outcome = OUTCOME_RETRY;
  bit either = 0;
  int resp;
  int ack;
  realtime reset_time;
  logic [31:0] value;
  logic [31:0] stale = 32'h0;
  bit stale_known = 0;
  int fresh_index;
  bit fresh_write = 1'($urandom % 2);
  bit finished_fresh = 1;
  bit finished_survivor = 1;
  string round;

  alive = 0;
  go[reset_b] = mode != 1;
  go[survivor] = mode != 0;
  for (int d = 0; d < 2; d++) begin
    write[d] = 1'($urandom % 2);
    index[d] = $urandom % STALE_REGS;
    do data[d] = $urandom & reg_write_mask(stale_address(index[d]));
    while (data[d] == 32'h0);
  end
  stale_load_registers();
  for (int d = 0; d < 2; d++) old_value[d] = stale_model[!d][index[d]];
  wait_sideband_quiet();

  // GO in a random order, then the reset
  for (int k = 0; k < 2; k++) begin
    bit d = k == 0 ? first_b : !first_b;
    if (k == 1) repeat (other_delay) @(posedge aclk_b);
    first_frame[!d] = wire_frames(!d);
    go_time[d] = $realtime;
    if (go[d]) stale_go(d, index[d], write[d], data[d]);
  end
  repeat (reset_delay) @(posedge aclk_b);
  #0.3;

  // What the surviving die has received from the reset die decides how its access ends
  reset_time = $realtime;
  if (go[survivor]) begin
    logic [5:0] request = write[survivor] ? SB_REG_WR : SB_REG_RD;
    resp = wire_find(reset_b, first_frame[reset_b], SB_REG_RESP, 6'h0);
    ack = wire_find(reset_b, first_frame[reset_b], SB_ACK, request);
    if (resp >= 0) begin
      outcome = OUTCOME_DONE;
      either = reset_time - wire_frame_end(reset_b, resp) < STALE_EDGE_CYCLES * ACLK_NS;
    end else if (ack >= 0) begin
      outcome = OUTCOME_ERR;
      either = reset_time - wire_frame_end(reset_b, ack) < STALE_EDGE_CYCLES * ACLK_NS;
    end
    stale_outcomes[outcome]++;
  end

  // The reset die's own access is gone, and the answer it was owed names its register
  if (go[reset_b]) begin
    if (wire_find(survivor, first_frame[survivor], SB_REG_RESP, 6'h0) < 0) stale_resets_in_flight++;
    stale = write[reset_b] ? 32'h0 : stale_model[survivor][index[reset_b]];
    stale_known = 1;
  end
  round = $sformatf("round %0d (reset of %s %0d aclk cycles after the first GO)", number,
                    die_name(reset_b), other_delay + reset_delay);
  for (int d = 0; d < 2; d++)
    if (go[d])
      tb_note($sformatf("%s: die %s started a %s of 0x%03h", round, die_name(d),
                        access_kind(write[d]), stale_address(index[d])));
  stale_reset(reset_b);
  for (int r = 0; r < STALE_REGS; r++) stale_model[reset_b][r] = reg_reset_value(stale_address(r));

  read_reg(reset_b, CD_RMT_CTRL, value);
  if (value !== 32'h0)
    tb_error($sformatf("%s: die %s CD_RMT_CTRL reads %h after its reset", round,
                       die_name(reset_b), value));
  // A write cut by the reset may or may not have been carried out
  if (go[reset_b] && write[reset_b]) begin
    read_reg(survivor, stale_address(index[reset_b]), value);
    if (value !== stale_model[survivor][index[reset_b]] && value !== data[reset_b])
      tb_error($sformatf("%s: die %s's 0x%03h reads %h after a write of %h cut by the partner's reset, held %h",
                         round, die_name(survivor), stale_address(index[reset_b]), value,
                         data[reset_b], stale_model[survivor][index[reset_b]]));
    stale_model[survivor][index[reset_b]] = value;
  end

  // A fresh access to another register, so a stale answer cannot pass for it
  fresh_index = go[reset_b] ? (index[reset_b] + 1 + $urandom % (STALE_REGS - 1)) % STALE_REGS
                            : $urandom % STALE_REGS;
  fork
    stale_fresh(round, reset_b, fresh_index, fresh_write, stale, stale_known, finished_fresh);
    if (go[survivor])
      stale_survivor(round, survivor, index[survivor], write[survivor], data[survivor], outcome,
                     either, old_value[survivor], reset_time, finished_survivor);
  join

  // The reset die's registers: reset values, and what the survivor's access wrote after it
  for (int r = 0; r < STALE_REGS; r++) begin
    read_reg(reset_b, stale_address(r), value);
    if (value !== stale_model[reset_b][r])
      tb_error($sformatf("%s: die %s's 0x%03h reads %h, expected %h", round, die_name(reset_b),
                         stale_address(r), value, stale_model[reset_b][r]));
  end
  alive = finished_fresh && finished_survivor;
endtask

task automatic test_reg_resp_stale();
  int rounds = STALE_ROUNDS;
  logic [31:0] value;
  bit error;
  bit alive;
  bit ok;

  void'($value$plusargs("RMT_ROUNDS=%d", rounds));
  foreach (stale_outcomes[i]) stale_outcomes[i] = 0;
  stale_resets_in_flight = 0;
  stale_slowest = 0;
  reset_both();
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  random_axi(1, 6, REGION_BASIC, 1 << 16, 50, 15);
  random_axi(0, 6, REGION_BASIC, 1 << 16, 50, 15);
  drain(DRAIN_CYCLES, ok);
  if (!ok) return;

  // The first reset takes the link down, later rounds run on the sideband alone
  for (int n = 0; n < rounds; n++) begin
    stale_round(n, 1'($urandom % 2), alive);
    // A hung access stays hung, so the rest would only repeat the error
    if (!alive) return;
  end
  $display("RESULT reg_resp_stale rounds=%0d answered=%0d err=%0d sent_again=%0d owed_at_reset=%0d slowest_aclk=%0d",
           rounds, stale_outcomes[OUTCOME_DONE], stale_outcomes[OUTCOME_ERR],
           stale_outcomes[OUTCOME_RETRY], stale_resets_in_flight, stale_slowest);

  // Both dies still reach each other, and the link carries traffic after a training
  remote_access(1, CD_ID, 0, 0, value, error);
  if (error || value !== CD_ID_VALUE)
    tb_error($sformatf("remote read of A's CD_ID from B: ERR %0d data %h", error, value));
  remote_access(0, CD_ID, 0, 0, value, error);
  if (error || value !== CD_ID_VALUE)
    tb_error($sformatf("remote read of B's CD_ID from A: ERR %0d data %h", error, value));
  for (int d = 0; d < 2; d++)
    for (int r = 0; r < STALE_REGS; r++)
      write_reg(d, stale_address(r), reg_reset_value(stale_address(r)));
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  lane_ab.mon.allow_cut = 0;
  lane_ba.mon.allow_cut = 0;
  wait_lclk(2000);
  set_loss(0);
  random_axi(1, 6, REGION_BASIC, 1 << 16, 50, 15);
  random_axi(0, 6, REGION_BASIC, 1 << 16, 50, 15);
  drain(DRAIN_CYCLES, ok);
  expect_no_slverr("reg_resp_stale");
endtask
