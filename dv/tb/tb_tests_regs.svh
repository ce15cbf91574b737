// Register, counter, error log and remote access tests, included in tb_top after tb_tests.svh

import "DPI-C" function int tb_reg_header(
  input string name,
  output int unsigned value
);

import "DPI-C" function int unsigned tb_reg_indexed(input string name);

// Register map as the specification gives it
typedef enum {
  REG_RO,
  REG_RW,
  REG_WO,
  REG_W1C,
  REG_COUNT
} reg_kind_t;

typedef struct {
  string name;
  logic [11:0] address;
  reg_kind_t kind;
  logic [31:0] reset;
  logic [31:0] writable;
} reg_entry_t;

reg_entry_t reg_map[$];

function automatic void add_reg(string name, logic [11:0] address, reg_kind_t kind,
                                logic [31:0] reset, logic [31:0] writable);
  reg_entry_t entry;
  entry.name = name;
  entry.address = address;
  entry.kind = kind;
  entry.reset = reset;
  entry.writable = writable;
  reg_map.push_back(entry);
endfunction

function automatic void build_reg_map();
  if (reg_map.size() > 0) return;
  add_reg("CD_ID", 12'h000, REG_RO, 32'hCD2D_0110, 32'h0);
  add_reg("CD_LINK_CFG", 12'h004, REG_RW, 32'h0000_0224, 32'h0000_0F7F);
  add_reg("CD_LINK_CTRL", 12'h008, REG_WO, 32'h0, 32'h0);
  add_reg("CD_LINK_STS", 12'h00C, REG_RO, 32'h0, 32'h0);
  add_reg("CD_LANE_STS", 12'h010, REG_RO, 32'h0, 32'h0);
  add_reg("CD_RX_MAP0", 12'h014, REG_RO, 32'h3FFF_FFFF, 32'h0);
  add_reg("CD_RX_MAP1", 12'h018, REG_RO, 32'h3FFF_FFFF, 32'h0);
  add_reg("CD_RX_MAP2", 12'h01C, REG_RO, 32'h000F_FFFF, 32'h0);
  add_reg("CD_PWR_CFG", 12'h020, REG_RW, 32'h0010_0006, 32'hFFFF_0007);
  add_reg("CD_PWR_TMR", 12'h024, REG_RW, 32'h4000_1000, 32'hFFFF_FFFF);
  add_reg("CD_WPOL_CFG", 12'h028, REG_RW, 32'h0000_0400, 32'h0000_FFFF);
  add_reg("CD_CRD_ALLOC0", 12'h02C, REG_RW, 32'h1311_1301, 32'hFFFF_FFFF);
  add_reg("CD_CRD_ALLOC1", 12'h030, REG_RW, 32'h0000_6005, 32'h0000_FFFF);
  add_reg("CD_WRR", 12'h034, REG_RW, 32'h0004_4444, 32'h000F_FFFF);
  add_reg("CD_RTX_CFG", 12'h038, REG_RW, 32'h0808_0100, 32'hFFFF_FFFF);
  add_reg("CD_CRD_CFG", 12'h03C, REG_RW, 32'h0020_0200, 32'h00FF_FFFF);
  add_reg("CD_ERR_STS", 12'h040, REG_W1C, 32'h0, 32'h0);
  add_reg("CD_IRQ_EN", 12'h044, REG_RW, 32'h0, 32'h0000_00FF);
  add_reg("CD_ERR_LOG", 12'h048, REG_RO, 32'h0, 32'h0);
  add_reg("CD_RMT_CTRL", 12'h04C, REG_RW, 32'h0, 32'h0001_0FFF);
  add_reg("CD_RMT_WDATA", 12'h050, REG_RW, 32'h0, 32'hFFFF_FFFF);
  add_reg("CD_RMT_RDATA", 12'h054, REG_RO, 32'h0, 32'h0);
  add_reg("CD_WPOL_THR", 12'h058, REG_RW, 32'h0010_0C1E, 32'h00FF_7F7F);
  for (int c = 0; c < 5; c++) begin
    add_reg($sformatf("CD_TX_MSG%0d", c), 12'h100 + 12'(4 * c), REG_COUNT, 32'h0, 32'h0);
    add_reg($sformatf("CD_RX_MSG%0d", c), 12'h120 + 12'(4 * c), REG_COUNT, 32'h0, 32'h0);
  end
  add_reg("CD_TX_FLITS", 12'h140, REG_COUNT, 32'h0, 32'h0);
  add_reg("CD_RX_FLITS", 12'h144, REG_COUNT, 32'h0, 32'h0);
  add_reg("CD_CRC_ERRS", 12'h148, REG_COUNT, 32'h0, 32'h0);
  add_reg("CD_NAKS_TX", 12'h14C, REG_COUNT, 32'h0, 32'h0);
  add_reg("CD_NAKS_RX", 12'h150, REG_COUNT, 32'h0, 32'h0);
  add_reg("CD_REPLAYS", 12'h154, REG_COUNT, 32'h0, 32'h0);
  add_reg("CD_RETRAINS", 12'h158, REG_COUNT, 32'h0, 32'h0);
  add_reg("CD_TIMEOUTS", 12'h15C, REG_COUNT, 32'h0, 32'h0);
  for (int s = 0; s < 4; s++)
    add_reg($sformatf("CD_RES%0d", s), 12'h160 + 12'(4 * s), REG_COUNT, 32'h0, 32'h0);
  for (int l = 0; l < 18; l++)
    add_reg($sformatf("CD_LANE_ERR%0d", l), 12'h180 + 12'(4 * l), REG_COUNT, 32'h0, 32'h0);
  add_reg("CD_WAKE_LAST", 12'h200, REG_COUNT, 32'h0, 32'h0);
  add_reg("CD_WAKE_MAX", 12'h204, REG_COUNT, 32'h0, 32'h0);
  add_reg("CD_WAKES", 12'h208, REG_COUNT, 32'h0, 32'h0);
  add_reg("CD_FEC_CORR", 12'h20C, REG_COUNT, 32'h0, 32'h0);
  add_reg("CD_FEC_UNCORR", 12'h210, REG_COUNT, 32'h0, 32'h0);
endfunction

function automatic bit reg_mapped(logic [11:0] address);
  foreach (reg_map[i]) if (reg_map[i].address == address) return 1;
  return 0;
endfunction

// Header and localparam values against the specification's map
task automatic check_header_value(input string name, input logic [31:0] expected);
  int unsigned value;
  if (tb_reg_header(name, value) == 0) tb_error($sformatf("register header lacks %s", name));
  else if (value != expected)
    tb_error($sformatf("register header gives %s = %h, specification %h", name, value, expected));
endtask

task automatic test_reg_header();
  build_reg_map();
  foreach (reg_map[i]) begin
    string name = reg_map[i].name;
    bit indexed = 0;
    // Indexed registers beyond the first are reached through the header's macros from the base
    for (int k = 1; k < 18; k++)
      if (name == $sformatf("CD_TX_MSG%0d", k) || name == $sformatf("CD_RX_MSG%0d", k) ||
          name == $sformatf("CD_RES%0d", k) || name == $sformatf("CD_LANE_ERR%0d", k))
        indexed = 1;
    if (!indexed) check_header_value(name, 32'(reg_map[i].address));
    else if (tb_reg_indexed(name) != 32'(reg_map[i].address))
      tb_error($sformatf("register header places %s at %h, specification %h", name, tb_reg_indexed(
               name), reg_map[i].address));
    if (reg_map[i].kind == REG_RW && reg_map[i].reset != 0)
      check_header_value({name, "_RST"}, reg_map[i].reset);
  end
  check_header_value("CD_ID_VALUE", 32'hCD2D_0110);

  // Fields
  check_header_value("CD_LINK_CFG_WIDTH_MASK", 32'h3);
  check_header_value("CD_LINK_CFG_SPARE_EN", 32'h4);
  check_header_value("CD_LINK_CFG_WPOL_EN", 32'h8);
  check_header_value("CD_LINK_CFG_XMON_EN", 32'h10);
  check_header_value("CD_LINK_CFG_AUTO_TRAIN", 32'h20);
  check_header_value("CD_LINK_CFG_FEC_EN", 32'h40);
  check_header_value("CD_LINK_CFG_LT_THRESH_MASK", 32'hF00);
  check_header_value("CD_LINK_CFG_LT_THRESH_SHIFT", 32'd8);
  check_header_value("CD_LINK_CTRL_TRAIN", 32'h1);
  check_header_value("CD_LINK_CTRL_RETRAIN", 32'h2);
  check_header_value("CD_LINK_CTRL_DISABLE", 32'h4);
  check_header_value("CD_LINK_STS_ACTIVE", 32'h1);
  check_header_value("CD_LINK_STS_LSTATE_MASK", 32'hE);
  check_header_value("CD_LINK_STS_TX_WIDTH_MASK", 32'h30);
  check_header_value("CD_LINK_STS_RX_WIDTH_MASK", 32'hC0);
  check_header_value("CD_LINK_STS_PSTATE_MASK", 32'h300);
  check_header_value("CD_LINK_STS_REVERSED", 32'h400);
  check_header_value("CD_LINK_STS_SB_UP", 32'h800);
  check_header_value("CD_LINK_STS_FEC", 32'h1000);
  check_header_value("CD_LANE_STS_GOOD_MASK", 32'h3FFFF);
  check_header_value("CD_PWR_CFG_QSTATE_MASK", 32'h3);
  check_header_value("CD_PWR_CFG_QSTATE_SLEEP", 32'h2);
  check_header_value("CD_PWR_CFG_QSTATE_OFF", 32'h3);
  check_header_value("CD_PWR_CFG_STANDBY_EN", 32'h4);
  check_header_value("CD_PWR_CFG_IDLE_MASK", 32'hFFFF_0000);
  check_header_value("CD_PWR_TMR_QACCEPT_MASK", 32'h0000_FFFF);
  check_header_value("CD_PWR_TMR_QACTIVE_IDLE_MASK", 32'hFFFF_0000);
  check_header_value("CD_WPOL_CFG_WINDOW_MASK", 32'hFFFF);
  check_header_value("CD_CRD_ALLOC1_RAW_MASK", 32'hFF);
  check_header_value("CD_CRD_ALLOC1_POOL_CAP_MASK", 32'hFF00);
  check_header_value("CD_RTX_CFG_TIMEOUT_MASK", 32'h0000_FFFF);
  check_header_value("CD_RTX_CFG_COALESCE_MASK", 32'h00FF_0000);
  check_header_value("CD_RTX_CFG_RETRAIN_MASK", 32'hFF00_0000);
  check_header_value("CD_CRD_CFG_POLL_MASK", 32'h0000_FFFF);
  check_header_value("CD_CRD_CFG_ST_FLUSH_MASK", 32'h00FF_0000);
  check_header_value("CD_ERR_CRC", 32'h1);
  check_header_value("CD_ERR_RETRAIN", 32'h2);
  check_header_value("CD_ERR_LINK_DOWN", 32'h4);
  check_header_value("CD_ERR_PROTO", 32'h8);
  check_header_value("CD_ERR_SB", 32'h10);
  check_header_value("CD_ERR_CUT_PKT", 32'h20);
  check_header_value("CD_ERR_SLVERR", 32'h40);
  check_header_value("CD_ERR_LANE", 32'h80);
  check_header_value("CD_RMT_CTRL_ADDR_MASK", 32'hFFF);
  check_header_value("CD_RMT_CTRL_WRITE", 32'h1_0000);
  check_header_value("CD_RMT_CTRL_ERR", 32'h4000_0000);
  check_header_value("CD_RMT_CTRL_GO", 32'h8000_0000);
  check_header_value("CD_WPOL_THR_X8_MASK", 32'h7F);
  check_header_value("CD_WPOL_THR_X4_MASK", 32'h7F00);
  check_header_value("CD_WPOL_THR_BACKLOG_MASK", 32'hFF_0000);
  check_header_value("CD_PST_ACTIVE", 32'd0);
  check_header_value("CD_PST_STANDBY", 32'd1);
  check_header_value("CD_PST_SLEEP", 32'd2);
  check_header_value("CD_PST_OFF", 32'd3);

  // The testbench itself reads the map from the RTL's localparam file
  if (CD_ERR_STS != 12'h040 || CD_RMT_CTRL != 12'h04C || CD_WAKES != 12'h208 ||
      CD_LANE_ERR0 != 12'h180 || CD_RES0 != 12'h160 || CD_PWR_CFG_RST != 32'h0010_0006 ||
      CD_FEC_CORR != 12'h20C || CD_FEC_UNCORR != 12'h210 || CD_CFG_FEC_EN_BIT != 6 ||
      CD_CFG_LT_THRESH_LSB != 8 || CD_STS_FEC_BIT != 12)
    tb_error("cd_reg_defs.vh differs from the specification's register map");
endtask

// Every register at its reset value; counters of time are left out
task automatic check_reset_values(input bit on_b, input string when);
  build_reg_map();
  foreach (reg_map[i]) begin
    logic [31:0] value;
    logic [31:0] expected = reg_map[i].reset;
    logic [31:0] ignore = '0;
    if (reg_map[i].name == "CD_RES0") continue;
    // SB_UP rises as soon as the sideband has exchanged RESET frames
    if (reg_map[i].name == "CD_LINK_STS") ignore = 32'h800;
    read_reg(on_b, reg_map[i].address, value);
    if ((value & ~ignore) !== (expected & ~ignore))
      tb_error($sformatf(
               "die %s %s reads %h %s, reset value %h",
               on_b ? "B" : "A",
               reg_map[i].name,
               value,
               when,
               expected
               ));
  end
endtask

// Reset values, PSTRB writes, read-only writes, unmapped and unaligned addresses
task automatic test_reg_access();
  logic [31:0] value;
  logic [31:0] data;
  bit error;
  int unmapped = 0;
  build_reg_map();
  reset_both();
  check_reset_values(0, "after reset");
  check_reset_values(1, "after reset");

  // RW fields under random strobes
  for (int round = 0; round < 8; round++) begin
    foreach (reg_map[i]) begin
      logic [31:0] previous;
      logic [31:0] written = $urandom;
      logic [3:0] strobe = 4'($urandom);
      logic [31:0] byte_mask;
      logic [31:0] expected;
      if (reg_map[i].kind != REG_RW) continue;
      if (reg_map[i].name == "CD_LINK_CFG" && written[1:0] == 2'd3) written[1:0] = 2'd0;
      if (reg_map[i].name == "CD_RMT_CTRL") written[31] = 1'b0;
      if (round == 7) strobe = 4'hF;
      for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{strobe[b]}};
      die_a.apb.apb_read(reg_map[i].address, previous);
      die_a.apb.apb_access(reg_map[i].address, 1, written, strobe, value, error);
      if (error) tb_error($sformatf("%s write answered PSLVERR", reg_map[i].name));
      expected = (previous & ~(byte_mask & reg_map[i].writable)) |
                 (written & byte_mask & reg_map[i].writable);
      die_a.apb.apb_read(reg_map[i].address, value);
      if (value !== expected)
        tb_error($sformatf(
                 "%s reads %h after writing %h with PSTRB %b over %h, expected %h",
                 reg_map[i].name,
                 value,
                 written,
                 strobe,
                 previous,
                 expected
                 ));
    end
  end

  // Writes to read-only registers and counters are ignored without error
  foreach (reg_map[i]) begin
    logic [31:0] previous;
    if (reg_map[i].kind != REG_RO && reg_map[i].kind != REG_COUNT) continue;
    if (reg_map[i].name == "CD_LINK_STS" || reg_map[i].name.substr(0, 5) == "CD_RES") continue;
    die_a.apb.apb_read(reg_map[i].address, previous);
    die_a.apb.apb_access(reg_map[i].address, 1, ~previous, 4'hF, value, error);
    if (error) tb_error($sformatf("write to read-only %s answered PSLVERR", reg_map[i].name));
    die_a.apb.apb_read(reg_map[i].address, value);
    if (value !== previous)
      tb_error($sformatf("read-only %s changed from %h to %h on a write", reg_map[i].name, previous,
                         value));
  end
  die_a.apb.apb_read(CD_LINK_CTRL, value);
  if (value !== 32'h0) tb_error($sformatf("CD_LINK_CTRL reads %h, expected zero", value));

  // Unmapped and unaligned addresses
  for (int address = 0; address < 4096; address += 4) begin
    if (reg_mapped(12'(address))) continue;
    if (address > 12'h240 && ($urandom % 8) != 0) continue;
    unmapped++;
    die_a.apb.apb_access(12'(address), 0, 32'h0, 4'h0, value, error);
    if (!error || value !== 32'h0)
      tb_error($sformatf("read of unmapped 0x%03h: PSLVERR %0d data %h", address, error, value));
    die_a.apb.apb_access(12'(address), 1, 32'hFFFF_FFFF, 4'hF, value, error);
    if (!error) tb_error($sformatf("write of unmapped 0x%03h completed without PSLVERR", address));
  end
  foreach (reg_map[i]) begin
    for (int offset = 1; offset < 4; offset++) begin
      if (($urandom % 4) != 0) continue;
      die_a.apb.apb_access(reg_map[i].address + 12'(offset), 0, 32'h0, 4'h0, value, error);
      if (!error)
        tb_error($sformatf("unaligned read of 0x%03h completed without PSLVERR",
                           reg_map[i].address + 12'(offset)));
      die_a.apb.apb_access(reg_map[i].address + 12'(offset), 1, 32'h0, 4'hF, value, error);
      if (!error)
        tb_error($sformatf("unaligned write of 0x%03h completed without PSLVERR",
                           reg_map[i].address + 12'(offset)));
    end
  end
  die_a.apb.apb_read(CD_PWR_TMR, value);
  $display("RESULT reg_access registers=%0d unmapped_checked=%0d", reg_map.size(), unmapped);

  // Auxiliary reset returns every register to its reset value, and the first access completes
  die_a.apb.apb_write(CD_IRQ_EN, 32'hA5);
  @(posedge aclk_a);
  #0.3;
  arst_n_a = 1'b0;
  repeat (20) @(posedge aclk_a);
  #0.3;
  arst_n_a = 1'b1;
  @(posedge aclk_a);
  die_a.apb.apb_access(CD_ID, 0, 32'h0, 4'h0, value, error);
  if (error || value !== CD_ID_VALUE)
    tb_error($sformatf("first access after arst_n: PSLVERR %0d CD_ID %h", error, value));
  check_reset_values(0, "after the auxiliary reset");
endtask

// Clear every status bit and the log
task automatic clear_errors(input bit on_b);
  logic [31:0] value;
  write_reg(on_b, CD_ERR_STS, 32'hFF);
  read_reg(on_b, CD_ERR_STS, value);
  if (value !== 32'h0)
    tb_error($sformatf("die %s CD_ERR_STS reads %h after writing ones", on_b ? "B" : "A", value));
endtask

task automatic wait_aclk(input bit on_b, input int cycles);
  if (on_b) repeat (cycles) @(posedge aclk_b);
  else repeat (cycles) @(posedge aclk_a);
endtask

function automatic logic irq_of(bit on_b);
  return on_b ? die_b.irq : die_a.irq;
endfunction

// Wait for an error bit; then the log, the interrupt with and without its enable, and the clear
task automatic expect_error(input bit on_b, input int bit_number, input bit alone,
                            input int max_cycles);
  logic [31:0] status;
  logic [31:0] log_value;
  string die = on_b ? "B" : "A";
  longint unsigned start = lclk_cycle;
  do begin
    read_reg(on_b, CD_ERR_STS, status);
  end while (!status[bit_number] && lclk_cycle - start < longint'(max_cycles));
  if (!status[bit_number]) begin
    tb_error($sformatf("die %s CD_ERR_STS bit %0d never set (reads %h)", die, bit_number, status));
    return;
  end
  read_reg(on_b, CD_ERR_LOG, log_value);
  if (alone && log_value !== 32'(bit_number))
    tb_error($sformatf("die %s CD_ERR_LOG %0d, expected %0d", die, log_value, bit_number));
  else if (!alone && (log_value > 7 || !status[log_value[2:0]]))
    tb_error($sformatf("die %s CD_ERR_LOG %0d names no bit of CD_ERR_STS %h", die, log_value, status));
  $display("RESULT reg_errors die=%s bit=%0d status=%h log=%0d", die, bit_number, status, log_value);

  // Interrupt follows CD_ERR_STS & CD_IRQ_EN
  write_reg(on_b, CD_IRQ_EN, ~(32'h1 << bit_number) & 32'hFF & ~status);
  wait_aclk(on_b, 4);
  if (irq_of(on_b) !== 1'b0)
    tb_error($sformatf("die %s irq high with bit %0d disabled", die, bit_number));
  write_reg(on_b, CD_IRQ_EN, 32'h1 << bit_number);
  wait_aclk(on_b, 4);
  if (irq_of(on_b) !== 1'b1) tb_error($sformatf("die %s irq low with bit %0d enabled", die,
                                                bit_number));
  write_reg(on_b, CD_ERR_STS, status & ~(32'h1 << bit_number));
  read_reg(on_b, CD_ERR_STS, log_value);
  if (!log_value[bit_number])
    tb_error($sformatf("die %s writing ones to other bits cleared bit %0d", die, bit_number));
  write_reg(on_b, CD_ERR_STS, 32'h1 << bit_number);
  read_reg(on_b, CD_ERR_STS, status);
  if (status[bit_number])
    tb_error($sformatf("die %s bit %0d not cleared by writing one", die, bit_number));
  wait_aclk(on_b, 4);
  if (irq_of(on_b) !== 1'b0) tb_error($sformatf("die %s irq high after the clear", die));
  write_reg(on_b, CD_IRQ_EN, 32'h0);
  clear_errors(on_b);
endtask

// Every CD_ERR_STS bit caused at the top level
task automatic test_reg_errors();
  bit ok;
  logic [31:0] value;

  // LANE: lane 3 turns to garbage once its lane test has begun
  reset_both();
  fork
    begin
      wait (lane_ab.mon.lane_ltest[3]);
      lane_ab.fail_lane = 3;
      lane_ab.fail_cycle = longint'(lane_ab.cycle) + 8;
      lane_ab.fail_garbage = 1;
    end
  join_none
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  expect_error(1, CD_ERR_LANE_BIT, 1, 2000);
  die_b.apb.apb_read(CD_LANE_ERR0 + 12'(4 * 3), value);
  if (value == 0) tb_error("die B CD_LANE_ERR3 is zero after lane 3 failed the lane test");
  clear_errors(0);

  // CRC: one damaged data flit
  die_a.stream_src.stream_send(8'd1, 8'd1, 8'd0, 1024);
  lane_ab.mon.corrupt_kind = 1;
  expect_error(1, CD_ERR_CRC_BIT, 1, 5000);

  // RETRAIN: requested by software
  die_a.apb.apb_write(CD_LINK_CTRL, RETRAIN);
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  expect_error(0, CD_ERR_RETRAIN_BIT, 1, 5000);
  clear_errors(1);

  // SB: bit errors on the sideband while the partner's registers are read
  sb_ab.error_ppm = 200000;
  die_a.apb.apb_write(CD_RMT_CTRL, 32'h8000_0000 | 32'(CD_ID));
  wait_lclk(4000);
  sb_ab.error_ppm = 0;
  wait_lclk(20000);
  die_b.apb.apb_read(CD_ERR_STS, value);
  expect_error(!value[CD_ERR_SB_BIT] ? 0 : 1, CD_ERR_SB_BIT, 1, 20000);
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  clear_errors(0);

  // SLVERR, CUT_PKT and LINK_DOWN: reads outstanding and a packet open at B's m_axis when A
  // disables the link
  die_b.mem.read_latency = 3000;
  die_b.stream_sink.tready_pct = 20;
  set_loss(1);
  for (int n = 0; n < 4; n++) die_a.axi.axi_read(8'(n), REGION_BASIC + 48'(n * 64), 0, 6, BURST_INCR);
  begin
    int unsigned beats_start = stream_ab.beats_checked;
    die_a.stream_src.stream_send(8'd2, 8'd2, 8'd0, 4096);
    while (stream_ab.beats_checked < beats_start + 4) wait_lclk(1);
  end

  // B's sink holds the packet open until B has seen the link go down
  die_b.stream_sink.hold = 1;
  die_a.apb.apb_write(CD_LINK_CTRL, 32'h4);
  begin
    longint unsigned start = lclk_cycle;
    do die_b.apb.apb_read(CD_LINK_STS, value);
    while (value[3:1] != CD_LST_DOWN && lclk_cycle - start < 20000);
  end
  if (value[3:1] != CD_LST_DOWN) tb_error("die B not DOWN after A disabled the link");
  die_b.apb.apb_read(CD_ERR_STS, value);
  if (!value[CD_ERR_LINK_DOWN_BIT])
    tb_error($sformatf("die B CD_ERR_STS %h lacks LINK_DOWN once the link is DOWN", value));
  die_b.stream_sink.hold = 0;
  expect_error(0, CD_ERR_SLVERR_BIT, 0, 20000);
  expect_error(1, CD_ERR_CUT_PKT_BIT, 0, 20000);
  if (stream_ab.packets_cut == 0)
    tb_error("die B did not close the packet open at its m_axis when the link went down");
  die_a.axi.wait_idle(20000, ok);
  if (!ok) tb_error("reads outstanding at the DISABLE were not completed");
  die_b.mem.read_latency = 4;
  die_b.stream_sink.tready_pct = 100;
  wait_lclk(8000);
  clear_errors(0);
  clear_errors(1);
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  wait_lclk(3000);
  set_loss(0);
  clear_errors(0);
  clear_errors(1);

  // PROTO: A's header grants B far more stream rows than A has, while A's sink holds its packets
  die_a.stream_sink.hold = 1;
  set_loss(1);
  for (int n = 0; n < 24; n++) die_b.stream_src.stream_send(8'd3, 8'd1, 8'd0, 4096);
  wait_lclk(400);

  // The protocol error takes the link down at once, so either transmitter may stop inside a flit
  lane_ab.mon.allow_cut = 1;
  lane_ba.mon.allow_cut = 1;
  lane_ab.mon.credit_boost_class = 3;
  lane_ab.mon.credit_boost = 100;

  // LINK_DOWN follows PROTO, so the irq checks start once the link is down
  begin
    longint unsigned start = lclk_cycle;
    do die_a.apb.apb_read(CD_LINK_STS, value);
    while (value[0] && lclk_cycle - start < 20000);
  end
  expect_error(0, CD_ERR_PROTO_BIT, 0, 20000);
  die_a.apb.apb_read(CD_LINK_STS, value);
  if (value[0]) tb_error("link still ACTIVE after a protocol error");
  die_a.stream_sink.hold = 0;
  die_b.stream_src.reset();
  wait_lclk(8000);
  lane_ab.mon.reinit_pending = 1;
  lane_ba.mon.reinit_pending = 1;
  bring_up(WIDTH_X16 | SPARE_EN, ok);
  if (!ok) return;
  lane_ab.mon.allow_cut = 0;
  lane_ba.mon.allow_cut = 0;
  wait_lclk(3000);
  set_loss(0);
  die_a.stream_src.stream_send(8'd4, 8'd1, 8'd0, 2048);
  die_b.stream_src.stream_send(8'd4, 8'd1, 8'd0, 2048);
endtask

// Remote register access over the sideband
task automatic remote_access(input bit from_b, input logic [11:0] address, input bit write,
                             input logic [31:0] data, output logic [31:0] read_data,
                             output bit error);
  logic [31:0] control;
  longint unsigned start = lclk_cycle;
  if (write) write_reg(from_b, CD_RMT_WDATA, data);
  write_reg(from_b, CD_RMT_CTRL, 32'h8000_0000 | (write ? 32'h1_0000 : 32'h0) | 32'(address));
  do begin
    read_reg(from_b, CD_RMT_CTRL, control);
  end while (control[31] && lclk_cycle - start < 40000);
  if (control[31]) tb_error($sformatf("remote access to 0x%03h still BUSY", address));
  if (control[11:0] !== address || control[16] !== write)
    tb_error($sformatf("CD_RMT_CTRL reads %h after an access to 0x%03h", control, address));
  error = control[30];
  read_reg(from_b, CD_RMT_RDATA, read_data);
endtask

task automatic test_reg_remote();
  bit ok;
  bit error;
  bit accepted;
  logic [31:0] value;
  logic [31:0] local_value;
  reset_both();

  // Sideband up, link DOWN
  die_a.apb.apb_poll(CD_LINK_STS, 32'h800, TRAIN_CYCLES, ok);
  remote_access(0, CD_ID, 0, 0, value, error);
  if (error || value !== CD_ID_VALUE)
    tb_error($sformatf("remote read of B's CD_ID: ERR %0d data %h", error, value));
  remote_access(1, CD_PWR_TMR, 0, 0, value, error);
  if (error || value !== CD_PWR_TMR_RST)
    tb_error($sformatf("remote read of A's CD_PWR_TMR: ERR %0d data %h", error, value));

  // Writes land in the partner's register and return zero data
  remote_access(0, CD_IRQ_EN, 1, 32'h0000_005A, value, error);
  die_b.apb.apb_read(CD_IRQ_EN, local_value);
  if (error || local_value !== 32'h5A || value !== 32'h0)
    tb_error($sformatf("remote write of B's CD_IRQ_EN: ERR %0d, B reads %h, RDATA %h", error,
                       local_value, value));
  die_b.apb.apb_write(CD_IRQ_EN, 32'h0);
  remote_access(1, CD_WPOL_CFG, 1, 32'h0000_0321, value, error);
  die_a.apb.apb_read(CD_WPOL_CFG, local_value);
  if (error || local_value !== 32'h321)
    tb_error($sformatf("remote write of A's CD_WPOL_CFG: ERR %0d, A reads %h", error, local_value));

  // Addresses the partner rejects
  remote_access(0, 12'h0F0, 0, 0, value, error);
  if (!error) tb_error("remote read of unmapped 0x0F0 did not set ERR");
  remote_access(0, 12'h046, 1, 32'h1, value, error);
  if (!error) tb_error("remote write of unaligned 0x046 did not set ERR");
  remote_access(0, CD_ID, 0, 0, value, error);
  if (error || value !== CD_ID_VALUE) tb_error("ERR or data wrong on the access after a rejected one");

  // Writes to CD_RMT_CTRL and CD_RMT_WDATA while BUSY are ignored
  die_a.apb.apb_write(CD_RMT_WDATA, 32'h0000_0077);
  die_a.apb.apb_write(CD_RMT_CTRL, 32'h8001_0000 | 32'(CD_IRQ_EN));
  die_a.apb.apb_write(CD_RMT_CTRL, 32'h8000_0000 | 32'(CD_ID));
  die_a.apb.apb_write(CD_RMT_WDATA, 32'h0000_0011);
  die_a.apb.apb_read(CD_RMT_CTRL, value);
  if (!value[31]) tb_error("CD_RMT_CTRL not BUSY right after GO");
  do die_a.apb.apb_read(CD_RMT_CTRL, value); while (value[31]);
  die_b.apb.apb_read(CD_IRQ_EN, local_value);
  if (value[11:0] !== CD_IRQ_EN || !value[16] || local_value !== 32'h77)
    tb_error($sformatf("writes while BUSY were not ignored: CD_RMT_CTRL %h, B CD_IRQ_EN %h", value,
                       local_value));
  die_b.apb.apb_write(CD_IRQ_EN, 32'h0);

  // While the link trains
  die_a.apb.apb_write(CD_LINK_CFG, WIDTH_X16 | SPARE_EN);
  die_b.apb.apb_write(CD_LINK_CFG, WIDTH_X16 | SPARE_EN | AUTO_TRAIN);
  die_a.apb.apb_write(CD_LINK_CTRL, TRAIN);
  for (int n = 0; n < 6; n++) begin
    remote_access(n % 2, CD_CRD_ALLOC0, 0, 0, value, error);
    if (error || value !== CD_CRD_ALLOC0_RST)
      tb_error($sformatf("remote read during training: ERR %0d data %h", error, value));
  end
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  die_b.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  if (!ok) return;

  // While power messages are on the sideband
  wait_lclk(2000);
  fork
    die_a.qchan_request(SLEEP, 20000, accepted);
    begin
      for (int n = 0; n < 4; n++) begin
        remote_access(1, CD_ID, 0, 0, value, error);
        if (error || value !== CD_ID_VALUE)
          tb_error($sformatf("remote read around a SLEEP handshake: ERR %0d data %h", error, value));
      end
    end
  join
  $display("RESULT reg_remote sleep_accepted=%0d", accepted);
  die_a.qch.withdraw(20000);
  die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, TRAIN_CYCLES, ok);
  random_axi(1, 8, REGION_BASIC, 1 << 16, 50, 15);
  random_axi(0, 8, REGION_BASIC, 1 << 16, 50, 15);
endtask

// Counters of one die against the lane monitors
localparam int COUNTER_REGS = 20;

task automatic read_counters(input bit on_b, output logic [31:0] values[COUNTER_REGS]);
  for (int c = 0; c < 5; c++) begin
    read_reg(on_b, CD_TX_MSG0 + 12'(4 * c), values[c]);
    read_reg(on_b, CD_RX_MSG0 + 12'(4 * c), values[5+c]);
  end
  for (int k = 0; k < 8; k++) read_reg(on_b, CD_TX_FLITS + 12'(4 * k), values[10+k]);
  read_reg(on_b, CD_WAKES, values[18]);
  read_reg(on_b, CD_RES0, values[19]);
endtask

function automatic longint unsigned class_messages(bit from_b, int class_index);
  int unsigned counts[8];
  for (int k = 0; k < 8; k++) counts[k] = from_b ? lane_ba.mon.messages[k] : lane_ab.mon.messages[k];
  case (class_index)
    0: return counts[1];
    1: return counts[2] + counts[3];
    2: return counts[4];
    3: return counts[6];
    default: return counts[7];
  endcase
endfunction

int unsigned wakes_seen[2] = '{0, 0};
bit wake_counting = 0;

task automatic count_wakes();
  int previous[2] = '{0, 0};
  // Power-up passes through P1 during training, so count from the first SYNC on
  wait (lane_ab.mon.syncs > 0 && lane_ba.mon.syncs > 0);
  while (wake_counting) begin
    @(posedge lclk);
    for (int d = 0; d < 2; d++) begin
      int state = tx_power_state(d);
      if (previous[d] == 1 && state == 0) begin
        wakes_seen[d]++;
        tb_note($sformatf("die %s wake %0d", d ? "B" : "A", wakes_seen[d]));
      end
      previous[d] = state;
    end
  end
endtask

task automatic compare_counter(input string die, input string name, input longint unsigned seen,
                               input longint unsigned expected);
  $display("RESULT counters die=%s %s=%0d expected=%0d", die, name, seen, expected);
  if (seen != expected)
    tb_error($sformatf("die %s %s reads %0d, the monitors count %0d", die, name, seen, expected));
endtask

task automatic check_counters(output logic [31:0] a_values[COUNTER_REGS],
                              output logic [31:0] b_values[COUNTER_REGS], input bit crc_exact);
  read_counters(0, a_values);
  read_counters(1, b_values);
  for (int d = 0; d < 2; d++) begin
    string die = d ? "B" : "A";
    logic [31:0] v[COUNTER_REGS];
    int unsigned tx_flits = d ? lane_ba.mon.data_flits : lane_ab.mon.data_flits;
    int unsigned rx_new = d ? lane_ab.mon.data_flits - lane_ab.mon.replayed_flits
                            : lane_ba.mon.data_flits - lane_ba.mon.replayed_flits;
    int unsigned naks_sent = d ? lane_ba.mon.naks : lane_ab.mon.naks;
    int unsigned naks_in = d ? lane_ab.mon.naks - lane_ab.mon.corrupted_kind[3]
                             : lane_ba.mon.naks - lane_ba.mon.corrupted_kind[3];
    int unsigned replays = d ? lane_ba.mon.replays : lane_ab.mon.replays;
    int unsigned retrains = (d ? lane_ba.mon.trainings : lane_ab.mon.trainings) - 1;
    v = d ? b_values : a_values;
    for (int c = 0; c < 5; c++) begin
      compare_counter(die, $sformatf("CD_TX_MSG%0d", c), v[c], class_messages(d, c));
      compare_counter(die, $sformatf("CD_RX_MSG%0d", c), v[5+c], class_messages(!d, c));
    end
    compare_counter(die, "CD_TX_FLITS", v[10], tx_flits);
    compare_counter(die, "CD_RX_FLITS", v[11], rx_new);
    check_crc_errors(die, v[12], !d, crc_exact);
    compare_counter(die, "CD_NAKS_TX", v[13], naks_sent);
    compare_counter(die, "CD_NAKS_RX", v[14], naks_in);
    compare_counter(die, "CD_REPLAYS", v[15], replays);
    compare_counter(die, "CD_RETRAINS", v[16], retrains);
    $display("RESULT counters die=%s CD_TIMEOUTS=%0d (not predicted)", die, v[17]);
    compare_counter(die, "CD_WAKES", v[18], wakes_seen[d]);
  end
endtask

// Counters after a scenario, then through a reset of die A's link domain alone
task automatic test_reg_counters(input int scenario);
  bit ok;
  logic [31:0] a_before[COUNTER_REGS];
  logic [31:0] b_before[COUNTER_REGS];
  logic [31:0] a_after[COUNTER_REGS];
  logic [31:0] b_after[COUNTER_REGS];
  logic [31:0] lanes[18];
  wake_counting = 1;
  fork
    count_wakes();
  join_none
  case (scenario)
    1: test_random_mixed();
    2: test_retry_fer();
    3: test_lane_repair();
    default: begin
      reset_both();
      bring_up(WIDTH_X16 | SPARE_EN, ok);
      if (!ok) return;
      for (int round = 0; round < 4; round++) begin
        start_mixed_traffic(20, 2, 2);
        wait_lclk(500);
        if (round % 2) lane_ab.mon.corrupt_kind = 1;
        else lane_ba.mon.corrupt_kind = 1;
        drain(DRAIN_CYCLES, ok);
        if (!ok) return;
        wait_lclk(1000);
      end
    end
  endcase
  drain(DRAIN_CYCLES * 2, ok);
  if (!ok) return;
  wait_lclk(2000);
  wait_standby(0, 4000, ok);
  wait_standby(1, 4000, ok);
  wait_lclk(200);
  wake_counting = 0;
  check_counters(a_before, b_before, scenario == 3);
  for (int d = 0; d < 2; d++) begin
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    read_reg(d, CD_FEC_CORR, corrected);
    read_reg(d, CD_FEC_UNCORR, uncorrected);
    compare_counter(d ? "B" : "A", "CD_FEC_CORR", corrected,
                    d ? lane_ab.mon.rx_fec_corrected : lane_ba.mon.rx_fec_corrected);
    compare_counter(d ? "B" : "A", "CD_FEC_UNCORR", uncorrected,
                    d ? lane_ab.mon.rx_fec_uncorrected : lane_ba.mon.rx_fec_uncorrected);
  end
  for (int l = 0; l < 18; l++) read_reg(1, CD_LANE_ERR0 + 12'(4 * l), lanes[l]);
  for (int l = 0; l < 18; l++) begin
    bit dead = scenario == 3 && l == fail_lane;
    $display("RESULT counters die=B CD_LANE_ERR%0d=%0d", l, lanes[l]);
    if (dead && lanes[l] == 0) tb_error($sformatf("die B CD_LANE_ERR%0d is zero after the lane died", l));
    if (!dead && lanes[l] != 0) tb_error($sformatf("die B CD_LANE_ERR%0d counts %0d errors", l, lanes[l]));
  end

  // Link domain of A alone in reset: counters keep their values
  lane_ab.mon.allow_cut = 1;
  #0.7;
  lrst_n_a = 1'b0;
  wait_lclk(200);
  lrst_n_a = 1'b1;
  wait_lclk(200);
  read_counters(0, a_after);
  read_counters(1, b_after);
  for (int k = 0; k < COUNTER_REGS - 1; k++) begin
    if (a_after[k] != a_before[k])
      tb_error($sformatf("die A counter %0d went from %0d to %0d over its link reset", k,
                         a_before[k], a_after[k]));
    if (k < 17 && b_after[k] != b_before[k])
      tb_error($sformatf("die B counter %0d went from %0d to %0d over A's link reset", k,
                         b_before[k], b_after[k]));
  end
  if (a_after[19] < a_before[19]) tb_error("die A CD_RES0 went backwards over its link reset");
endtask

task automatic run_regs_test(input string name, output bit found);
  found = 1;
  case (name)
    "reg_header": fork test_reg_header(); join
    "reg_access": fork test_reg_access(); join
    "reg_errors": fork test_reg_errors(); join
    "reg_remote": fork test_reg_remote(); join
    "reg_counters": fork test_reg_counters(0); join
    "reg_counters_mixed": fork test_reg_counters(1); join
    "reg_counters_fer": fork test_reg_counters(2); join
    "reg_counters_lane": fork test_reg_counters(3); join
    default: run_fec_test(name, found);
  endcase
endtask
