// APB register map, crossings, counters and remote access of cd_reg

module tb_cd_reg;

  localparam int MSG_W = 54;
  localparam int LANES = 18;
  localparam logic [5:0] OP_REG_RD = 6'h0D;
  localparam logic [5:0] OP_REG_WR = 6'h0E;
  localparam logic [5:0] OP_REG_RESP = 6'h0F;
  localparam int APB_TIMEOUT = 200;

  // Register table, typed in from the interface specification
  typedef enum int {
    RO,
    RW,
    WO,
    W1C,
    CNT
  } kind_e;
  typedef struct {
    logic [11:0] addr;
    kind_e kind;
    logic [31:0] reset;
    logic [31:0] mask;
    string name;
  } reg_t;
  reg_t table_regs[$];

  // Clocks and resets
  logic aclk = 1'b0;
  logic lclk = 1'b0;
  logic arst_in_n = 1'b1;
  logic lrst_in_n = 1'b1;
  logic arst_n;
  logic lrst_n;
  logic lnk_in_reset;

  // APB
  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Sideband client port
  logic sbd_reg_valid = 1'b0;
  logic [MSG_W-1:0] sbd_reg_msg = '0;
  logic reg_sbd_ready;
  logic reg_sbd_valid;
  logic [MSG_W-1:0] reg_sbd_msg;
  logic sbd_reg_ready = 1'b0;

  // Configuration outputs
  logic [1:0] cfg_width;
  logic cfg_spare_en, cfg_wpol_en, cfg_xmon_en, cfg_auto_train;
  logic cfg_train, cfg_retrain, cfg_disable;
  logic [39:0] cfg_crd_alloc;
  logic [ 7:0] cfg_pool_cap;
  logic [19:0] cfg_wrr;
  logic [15:0] cfg_replay_timeout;
  logic [7:0] cfg_ack_coalesce, cfg_retrain_thresh;
  logic [15:0] cfg_crd_poll;
  logic [ 7:0] cfg_st_flush;
  logic [15:0] cfg_idle_timer, cfg_wpol_window;
  logic [31:0] cfg_wpol_thr;
  logic [1:0] cfg_qstate;
  logic cfg_standby_en;
  logic [15:0] cfg_qaccept_to, cfg_qactive_idle;
  logic reg_trn_fec_en;
  logic [3:0] cfg_lt_thresh;

  // Status and events
  logic [2:0] trn_reg_lstate = '0;
  logic [1:0] trn_reg_tx_width = '0;
  logic [1:0] trn_reg_rx_width = '0;
  logic [LANES-1:0] trn_reg_good = '0;
  logic [79:0] trn_reg_rx_map = '0;
  logic trn_reg_reversed = 1'b0;
  logic trn_reg_retrain = 1'b0;
  logic trn_fec_on = 1'b0;
  logic [4:0] pck_reg_tx_msg = '0;
  logic [4:0] upk_reg_rx_msg = '0;
  logic upk_reg_proto_err = 1'b0;
  logic [6:0] rtx_reg_evt = '0;
  logic [LANES-1:0] lan_reg_lane_err = '0;
  logic axs_reg_slverr = 1'b0;
  logic stm_reg_cut = 1'b0;
  logic fec_reg_end = 1'b0;
  logic [3:0] fec_reg_corrected = '0;
  logic fec_reg_uncorr = 1'b0;
  logic [1:0] pwr_reg_pstate = 2'd0;
  logic pwr_reg_wake_valid = 1'b0;
  logic [15:0] pwr_reg_wake_lat = '0;
  logic sbd_up = 1'b0;
  logic sbd_reg_err = 1'b0;
  logic sbd_reg_lost = 1'b0;
  logic sbd_reg_flush = 1'b0;

  // Test state
  int seed = 1;
  int errors = 0;
  int checks = 0;
  logic [31:0] model[logic [11:0]];
  int unsigned cnt_model[logic [11:0]];
  int unsigned res_model[4];
  int train_pulses = 0;
  int retrain_pulses = 0;
  bit pulses_on = 1'b0;
  bit fec_direct = 1'b0;
  logic [7:0] err_seen = '0;

  // Core clock gate with cd_trn's edge detectors behind it. The testbench
  // drives the enable between lclk edges, as cd_pwr does from a flop.
  logic core_en = 1'b1;
  logic core_clk;
  logic core_train_q;
  logic core_disable_q;
  int core_edges = 0;
  int core_trains = 0;
  int core_disables = 0;
  int core_last_train = 0;
  int core_last_disable = 0;
  bit core_flicker = 1'b0;

  always #5000 aclk = ~aclk;
  always #1042 lclk = ~lclk;

  // Reset synchronizers as in cd_top, starting high so that the first reset
  // has a falling edge to act on
  logic [1:0] arst_pipe = 2'b11;
  logic [1:0] lrst_pipe = 2'b11;
  logic lrst_raw_n;

  assign lrst_raw_n = lrst_in_n & arst_in_n;

  always @(posedge aclk or negedge arst_in_n) begin
    if (!arst_in_n) arst_pipe <= 2'b00;
    else arst_pipe <= {arst_pipe[0], 1'b1};
  end
  assign arst_n = arst_pipe[1];

  always @(posedge lclk or negedge lrst_raw_n) begin
    if (!lrst_raw_n) lrst_pipe <= 2'b00;
    else lrst_pipe <= {lrst_pipe[0], 1'b1};
  end
  assign lrst_n = lrst_pipe[1];

  logic [1:0] lnk_pipe = 2'b00;
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) lnk_pipe <= 2'b11;
    else lnk_pipe <= {lnk_pipe[0], ~lrst_n};
  end
  assign lnk_in_reset = lnk_pipe[1];

  cd_reg u_dut (
      .aclk(aclk),
      .arst_n(arst_n),
      .lclk(lclk),
      .lrst_n(lrst_n),
      .lnk_in_reset(lnk_in_reset),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b000),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .sbd_reg_valid(sbd_reg_valid),
      .sbd_reg_msg(sbd_reg_msg),
      .reg_sbd_ready(reg_sbd_ready),
      .reg_sbd_valid(reg_sbd_valid),
      .reg_sbd_msg(reg_sbd_msg),
      .sbd_reg_ready(sbd_reg_ready),
      .cfg_width(cfg_width),
      .cfg_spare_en(cfg_spare_en),
      .cfg_wpol_en(cfg_wpol_en),
      .cfg_xmon_en(cfg_xmon_en),
      .cfg_auto_train(cfg_auto_train),
      .cfg_train(cfg_train),
      .cfg_retrain(cfg_retrain),
      .cfg_disable(cfg_disable),
      .cfg_crd_alloc(cfg_crd_alloc),
      .cfg_pool_cap(cfg_pool_cap),
      .cfg_wrr(cfg_wrr),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_ack_coalesce(cfg_ack_coalesce),
      .cfg_retrain_thresh(cfg_retrain_thresh),
      .cfg_crd_poll(cfg_crd_poll),
      .cfg_st_flush(cfg_st_flush),
      .cfg_idle_timer(cfg_idle_timer),
      .cfg_wpol_window(cfg_wpol_window),
      .cfg_wpol_thr(cfg_wpol_thr),
      .cfg_qstate(cfg_qstate),
      .cfg_standby_en(cfg_standby_en),
      .cfg_qaccept_to(cfg_qaccept_to),
      .cfg_qactive_idle(cfg_qactive_idle),
      .reg_trn_fec_en(reg_trn_fec_en),
      .cfg_lt_thresh(cfg_lt_thresh),
      .trn_reg_lstate(trn_reg_lstate),
      .trn_reg_tx_width(trn_reg_tx_width),
      .trn_reg_rx_width(trn_reg_rx_width),
      .trn_reg_good(trn_reg_good),
      .trn_reg_rx_map(trn_reg_rx_map),
      .trn_reg_reversed(trn_reg_reversed),
      .trn_reg_retrain(trn_reg_retrain),
      .trn_fec_on(trn_fec_on),
      .pck_reg_tx_msg(pck_reg_tx_msg),
      .upk_reg_rx_msg(upk_reg_rx_msg),
      .upk_reg_proto_err(upk_reg_proto_err),
      .rtx_reg_evt(rtx_reg_evt),
      .lan_reg_lane_err(lan_reg_lane_err),
      .axs_reg_slverr(axs_reg_slverr),
      .stm_reg_cut(stm_reg_cut),
      .fec_reg_end(fec_reg_end),
      .fec_reg_corrected(fec_reg_corrected),
      .fec_reg_uncorr(fec_reg_uncorr),
      .pwr_reg_pstate(pwr_reg_pstate),
      .pwr_reg_wake_valid(pwr_reg_wake_valid),
      .pwr_reg_wake_lat(pwr_reg_wake_lat),
      .pwr_reg_clk_en(core_en),
      .sbd_up(sbd_up),
      .sbd_reg_err(sbd_reg_err),
      .sbd_reg_lost(sbd_reg_lost),
      .sbd_reg_flush(sbd_reg_flush)
  );

  cd_clk_gate u_core_gate (
      .clk_in (lclk),
      .en     (core_en),
      .test_en(1'b0),
      .clk_out(core_clk)
  );

  always @(posedge core_clk or negedge lrst_n) begin
    if (!lrst_n) begin
      core_train_q   <= 1'b0;
      core_disable_q <= 1'b0;
    end else begin
      core_edges++;
      if (cfg_train && !core_train_q) begin
        core_trains++;
        core_last_train = core_edges;
      end
      if (cfg_disable && !core_disable_q) begin
        core_disables++;
        core_last_disable = core_edges;
      end
      core_train_q   <= cfg_train;
      core_disable_q <= cfg_disable;
    end
  end

  // Register table
  function automatic void add(string name, logic [11:0] addr, kind_e kind, logic [31:0] reset,
                              logic [31:0] mask);
    reg_t entry;
    entry.name  = name;
    entry.addr  = addr;
    entry.kind  = kind;
    entry.reset = reset;
    entry.mask  = mask;
    table_regs.push_back(entry);
  endfunction

  function automatic void build_table();
    add("CD_ID", 12'h000, RO, 32'hCD2D0110, 32'h0);
    add("CD_LINK_CFG", 12'h004, RW, 32'h00000224, 32'h00000F7F);
    add("CD_LINK_CTRL", 12'h008, WO, 32'h0, 32'h0);
    add("CD_LINK_STS", 12'h00C, RO, 32'h0, 32'h0);
    add("CD_LANE_STS", 12'h010, RO, 32'h0, 32'h0);
    add("CD_RX_MAP0", 12'h014, RO, 32'h0, 32'h0);
    add("CD_RX_MAP1", 12'h018, RO, 32'h0, 32'h0);
    add("CD_RX_MAP2", 12'h01C, RO, 32'h0, 32'h0);
    add("CD_PWR_CFG", 12'h020, RW, 32'h00100006, 32'hFFFF0007);
    add("CD_PWR_TMR", 12'h024, RW, 32'h40001000, 32'hFFFFFFFF);
    add("CD_WPOL_CFG", 12'h028, RW, 32'h00000400, 32'h0000FFFF);
    add("CD_CRD_ALLOC0", 12'h02C, RW, 32'h13111301, 32'hFFFFFFFF);
    add("CD_CRD_ALLOC1", 12'h030, RW, 32'h00006005, 32'h0000FFFF);
    add("CD_WRR", 12'h034, RW, 32'h00044444, 32'h000FFFFF);
    add("CD_RTX_CFG", 12'h038, RW, 32'h08080100, 32'hFFFFFFFF);
    add("CD_CRD_CFG", 12'h03C, RW, 32'h00200200, 32'h00FFFFFF);
    add("CD_ERR_STS", 12'h040, W1C, 32'h0, 32'h000000FF);
    add("CD_IRQ_EN", 12'h044, RW, 32'h0, 32'h000000FF);
    add("CD_ERR_LOG", 12'h048, RO, 32'h0, 32'h0);
    add("CD_RMT_CTRL", 12'h04C, RW, 32'h0, 32'h00010FFF);
    add("CD_RMT_WDATA", 12'h050, RW, 32'h0, 32'hFFFFFFFF);
    add("CD_RMT_RDATA", 12'h054, RO, 32'h0, 32'h0);
    add("CD_WPOL_THR", 12'h058, RW, 32'h00100C1E, 32'h00FF7F7F);
    for (int c = 0; c < 5; c++) add($sformatf("CD_TX_MSG%0d", c), 12'h100 + 4 * c, CNT, 0, 0);
    for (int c = 0; c < 5; c++) add($sformatf("CD_RX_MSG%0d", c), 12'h120 + 4 * c, CNT, 0, 0);
    add("CD_TX_FLITS", 12'h140, CNT, 0, 0);
    add("CD_RX_FLITS", 12'h144, CNT, 0, 0);
    add("CD_CRC_ERRS", 12'h148, CNT, 0, 0);
    add("CD_NAKS_TX", 12'h14C, CNT, 0, 0);
    add("CD_NAKS_RX", 12'h150, CNT, 0, 0);
    add("CD_REPLAYS", 12'h154, CNT, 0, 0);
    add("CD_RETRAINS", 12'h158, CNT, 0, 0);
    add("CD_TIMEOUTS", 12'h15C, CNT, 0, 0);
    for (int s = 0; s < 4; s++) add($sformatf("CD_RES%0d", s), 12'h160 + 4 * s, CNT, 0, 0);
    for (int l = 0; l < LANES; l++) add($sformatf("CD_LANE_ERR%0d", l), 12'h180 + 4 * l, CNT, 0, 0);
    add("CD_WAKE_LAST", 12'h200, CNT, 0, 0);
    add("CD_WAKE_MAX", 12'h204, CNT, 0, 0);
    add("CD_WAKES", 12'h208, CNT, 0, 0);
    add("CD_FEC_CORR", 12'h20C, CNT, 0, 0);
    add("CD_FEC_UNCORR", 12'h210, CNT, 0, 0);
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    foreach (table_regs[i]) if (table_regs[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void model_reset();
    model.delete();
    cnt_model.delete();
    foreach (table_regs[i]) begin
      if (table_regs[i].kind == CNT) cnt_model[table_regs[i].addr] = 0;
      else model[table_regs[i].addr] = table_regs[i].reset;
    end
    for (int s = 0; s < 4; s++) res_model[s] = 0;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // APB bus-functional model: drive and sample at the falling edge
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int waited = 0;
    @(negedge aclk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    @(negedge aclk);
    penable = 1'b1;
    forever begin
      #100;
      if (pready) break;
      if (waited++ > APB_TIMEOUT) begin
        $display("ERROR APB %s 0x%03h timed out", write ? "write" : "read", addr);
        errors++;
        break;
      end
      @(negedge aclk);
    end
    rdata  = prdata;
    slverr = pslverr;
    @(posedge aclk);
    #100;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b1, addr, data, strb, rdata, slverr);
    if (slverr !== !mapped(addr)) begin
      $display("ERROR write 0x%03h: PSLVERR %0b", addr, slverr);
      errors++;
    end
    checks++;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    apb(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr !== !mapped(addr)) begin
      $display("ERROR read 0x%03h: PSLVERR %0b", addr, slverr);
      errors++;
    end
    checks++;
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    apb_read(addr, data);
    if (data !== expected) begin
      $display("ERROR %s: 0x%03h read 0x%08h, expected 0x%08h", what, addr, data, expected);
      errors++;
    end
  endtask

  // Model of a write through the map
  task automatic model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] bytes = strobe_mask(strb);
    foreach (table_regs[i]) begin
      if (table_regs[i].addr == addr) begin
        if (table_regs[i].kind == RW) begin
          model[addr] = (model[addr] & ~(table_regs[i].mask & bytes)) |
              (data & table_regs[i].mask & bytes);
        end else if (table_regs[i].kind == W1C) begin
          model[addr] = model[addr] & ~(data & bytes);
        end
      end
    end
  endtask

  // Event pulses in the link domain, counted by the testbench
  always @(posedge lclk) begin
    if (pulses_on && lrst_n) begin
      logic [4:0] tx;
      logic [4:0] rx;
      logic [6:0] evt;
      logic [LANES-1:0] lane;
      logic retrain;
      logic wake;
      logic [15:0] lat;
      logic fec_end;
      logic [3:0] fec_corrected;
      logic fec_uncorr;
      tx = 5'($urandom) & 5'($urandom);
      rx = 5'($urandom) & 5'($urandom);
      evt = 7'($urandom) & 7'($urandom);
      lane = LANES'($urandom) & LANES'($urandom) & LANES'($urandom) & LANES'($urandom);
      retrain = ($urandom_range(15) == 0);
      wake = ($urandom_range(31) == 0);
      lat = 16'($urandom_range(40));
      fec_end = ($urandom_range(3) == 0);
      fec_corrected = 4'($urandom);
      fec_uncorr = ($urandom_range(4) == 0);
      if (evt[2]) err_seen[0] = 1'b1;
      if (retrain) err_seen[1] = 1'b1;
      if (|lane) err_seen[7] = 1'b1;
      pck_reg_tx_msg <= tx;
      upk_reg_rx_msg <= rx;
      rtx_reg_evt <= evt;
      lan_reg_lane_err <= lane;
      trn_reg_retrain <= retrain;
      pwr_reg_wake_valid <= wake;
      pwr_reg_wake_lat <= lat;
      fec_reg_end <= fec_end;
      fec_reg_corrected <= fec_corrected;
      fec_reg_uncorr <= fec_uncorr;
      if (fec_end) begin
        cnt_model[12'h20C] += fec_corrected;
        if (fec_uncorr) cnt_model[12'h210]++;
      end
      for (int c = 0; c < 5; c++) begin
        if (tx[c]) cnt_model[12'h100+4*c]++;
        if (rx[c]) cnt_model[12'h120+4*c]++;
      end
      for (int e = 0; e < 7; e++) begin
        // Counter order: TX_FLITS, RX_FLITS, CRC, NAKS_TX, NAKS_RX, REPLAYS, TIMEOUTS
        if (evt[e]) cnt_model[e==6?12'h15C : 12'h140+4*e]++;
      end
      if (retrain) cnt_model[12'h158]++;
      for (int l = 0; l < LANES; l++) if (lane[l]) cnt_model[12'h180+4*l]++;
      if (wake) begin
        cnt_model[12'h200] = lat;
        if (lat > cnt_model[12'h204]) cnt_model[12'h204] = lat;
        cnt_model[12'h208]++;
      end
    end else begin
      pck_reg_tx_msg <= '0;
      upk_reg_rx_msg <= '0;
      rtx_reg_evt <= '0;
      lan_reg_lane_err <= '0;
      trn_reg_retrain <= 1'b0;
      pwr_reg_wake_valid <= 1'b0;
      if (!fec_direct) begin
        fec_reg_end <= 1'b0;
        fec_reg_corrected <= 4'($urandom);
        fec_reg_uncorr <= 1'($urandom);
      end
    end
  end

  always @(posedge lclk) begin
    if (cfg_train) train_pulses++;
    if (cfg_retrain) retrain_pulses++;
  end

  // Residency: aclk cycles per power state since the auxiliary reset
  always @(posedge aclk) begin
    if (!arst_n) begin
      for (int s = 0; s < 4; s++) res_model[s] = 0;
    end else begin
      res_model[pwr_reg_pstate]++;
    end
  end

  // Checks of the configuration seen in the link domain
  task automatic check_link_cfg(string when);
    logic [31:0] m_link = model[12'h004];
    logic [31:0] m_pwr = model[12'h020];
    logic [31:0] m_tmr = model[12'h024];
    repeat (20) @(posedge aclk);
    @(posedge lclk);
    #10;
    checks++;
    if (cfg_width !== m_link[1:0] || cfg_spare_en !== m_link[2] || cfg_wpol_en !== m_link[3] ||
        cfg_xmon_en !== m_link[4] || cfg_auto_train !== m_link[5] ||
        reg_trn_fec_en !== m_link[6] || cfg_lt_thresh !== m_link[11:8] ||
        cfg_crd_alloc !== {model[12'h030][7:0], model[12'h02C]} ||
        cfg_pool_cap !== model[12'h030][15:8] || cfg_wrr !== model[12'h034][19:0] ||
        cfg_replay_timeout !== model[12'h038][15:0] ||
        cfg_ack_coalesce !== model[12'h038][23:16] ||
        cfg_retrain_thresh !== model[12'h038][31:24] ||
        cfg_crd_poll !== model[12'h03C][15:0] || cfg_st_flush !== model[12'h03C][23:16] ||
        cfg_idle_timer !== m_pwr[31:16] || cfg_wpol_window !== model[12'h028][15:0] ||
        cfg_wpol_thr !== model[12'h058] || cfg_qstate !== m_pwr[1:0] ||
        cfg_standby_en !== m_pwr[2] || cfg_qaccept_to !== m_tmr[15:0] ||
        cfg_qactive_idle !== m_tmr[31:16]) begin
      $display("ERROR %s: configuration outputs differ from the registers", when);
      $display("  width %0d spare %0b alloc %h pool %h wrr %h rtx %h/%h/%h poll %h flush %h",
               cfg_width, cfg_spare_en, cfg_crd_alloc, cfg_pool_cap, cfg_wrr, cfg_replay_timeout,
               cfg_ack_coalesce, cfg_retrain_thresh, cfg_crd_poll, cfg_st_flush);
      errors++;
    end
  endtask

  // Read every register and compare with the model
  task automatic check_all(string when);
    foreach (table_regs[i]) begin
      logic [11:0] addr = table_regs[i].addr;
      logic [31:0] data;
      if (table_regs[i].kind == CNT) begin
        if (addr >= 12'h160 && addr <= 12'h16C) begin
          int unsigned count_before = res_model[(addr-12'h160)/4];
          apb_read(addr, data);
          if (data < count_before || data > res_model[(addr-12'h160)/4]) begin
            $display("ERROR %s: %s read %0d, expected %0d to %0d", when, table_regs[i].name, data,
                     count_before, res_model[(addr-12'h160)/4]);
            errors++;
          end
        end else begin
          expect_read(addr, cnt_model[addr], {when, " ", table_regs[i].name});
        end
      end else if ((addr == 12'h040 || addr == 12'h048) && err_seen != 0) begin
        apb_read(addr, data);
        if (addr == 12'h040 && data !== {24'd0, err_seen}) begin
          $display("ERROR %s: error status 0x%02h, expected 0x%02h", when, data, err_seen);
          errors++;
        end
        if (addr == 12'h048 && (data > 7 || !err_seen[data[2:0]])) begin
          $display("ERROR %s: error log %0d is not among 0x%02h", when, data, err_seen);
          errors++;
        end
      end else if (addr == 12'h00C) begin
        expect_read(addr, {19'd0, trn_fec_on, sbd_up, 11'd0}, {when, " CD_LINK_STS"});
      end else begin
        expect_read(addr, model[addr], {when, " ", table_regs[i].name});
      end
    end
  endtask

  // Unmapped addresses complete with PSLVERR and read zero
  task automatic check_holes();
    logic [11:0] holes[$] = '{
        12'h05C,
        12'h060,
        12'h0FC,
        12'h114,
        12'h11C,
        12'h134,
        12'h170,
        12'h17C,
        12'h1C8,
        12'h214,
        12'h300,
        12'hFFC,
        12'h001,
        12'h006,
        12'h102
    };
    for (int i = 0; i < 6; i++) holes.push_back({$urandom_range(12'hFFF, 12'h214)} & 12'hFFF);
    foreach (holes[i]) begin
      logic [31:0] data;
      logic slverr;
      apb(1'b0, holes[i], 32'h0, 4'h0, data, slverr);
      if (!slverr || data !== 32'h0) begin
        $display("ERROR hole 0x%03h: read 0x%08h PSLVERR %0b", holes[i], data, slverr);
        errors++;
      end
      apb(1'b1, holes[i], $urandom, 4'hF, data, slverr);
      if (!slverr) begin
        $display("ERROR hole 0x%03h: write without PSLVERR", holes[i]);
        errors++;
      end
      checks += 2;
    end
  endtask

  // Random writes with strobes to the read-write registers
  task automatic random_writes(int count);
    reg_t rw[$];
    foreach (table_regs[i])
      if (table_regs[i].kind == RW && table_regs[i].addr != 12'h04C) rw.push_back(table_regs[i]);
    for (int n = 0; n < count; n++) begin
      reg_t target = rw[$urandom_range(rw.size()-1)];
      logic [31:0] data = $urandom;
      logic [3:0] strb = 4'($urandom);
      apb_write(target.addr, data, strb);
      model_write(target.addr, data, strb);
      if ($urandom_range(3) == 0) expect_read(target.addr, model[target.addr], "readback");
    end
  endtask

  // Each configuration register written alone must reach the link domain
  // without help from a later write to another register
  task automatic single_writes();
    logic [11:0] crossed[$] = '{
        12'h004,
        12'h020,
        12'h028,
        12'h02C,
        12'h030,
        12'h034,
        12'h038,
        12'h03C,
        12'h058
    };
    crossed.shuffle();
    foreach (crossed[i]) begin
      logic [31:0] mask;
      logic [31:0] data;
      foreach (table_regs[j]) if (table_regs[j].addr == crossed[i]) mask = table_regs[j].mask;
      do data = $urandom; while (((data ^ model[crossed[i]]) & mask) == 0);
      apb_write(crossed[i], data);
      model_write(crossed[i], data, 4'hF);
      check_link_cfg($sformatf("after a write to 0x%03h alone", crossed[i]));
    end
  endtask

  // Error status, log and interrupt
  task automatic check_errors();
    logic [31:0] data;
    apb_write(12'h044, 32'hFF);
    model_write(12'h044, 32'hFF, 4'hF);
    // Proto error from the link domain first, then a sideband error
    @(posedge lclk);
    upk_reg_proto_err <= 1'b1;
    @(posedge lclk);
    upk_reg_proto_err <= 1'b0;
    repeat (10) @(posedge aclk);
    @(posedge aclk);
    sbd_reg_err <= 1'b1;
    @(posedge aclk);
    sbd_reg_err <= 1'b0;
    repeat (4) @(posedge aclk);
    expect_read(12'h040, 32'h18, "error status");
    expect_read(12'h048, 32'd3, "first error");
    if (!irq) begin
      $display("ERROR irq low with errors enabled");
      errors++;
    end
    // W1C with a strobe that misses the byte clears nothing
    apb_write(12'h040, 32'h18, 4'h2);
    expect_read(12'h040, 32'h18, "W1C with strobe off");
    apb_write(12'h040, 32'h08, 4'h1);
    expect_read(12'h040, 32'h10, "W1C of PROTO");
    apb_write(12'h040, 32'hFF, 4'h1);
    expect_read(12'h040, 32'h00, "W1C of all");
    repeat (3) @(posedge aclk);
    if (irq) begin
      $display("ERROR irq high with no errors");
      errors++;
    end
    // Slave error and cut packet together; the log takes the lower bit
    @(posedge lclk);
    axs_reg_slverr <= 1'b1;
    stm_reg_cut <= 1'b1;
    @(posedge lclk);
    axs_reg_slverr <= 1'b0;
    stm_reg_cut <= 1'b0;
    repeat (10) @(posedge aclk);
    expect_read(12'h040, 32'h60, "slverr and cut");
    expect_read(12'h048, 32'd5, "log of slverr and cut");
    apb_write(12'h044, 32'h00);
    model_write(12'h044, 32'h00, 4'hF);
    repeat (3) @(posedge aclk);
    if (irq) begin
      $display("ERROR irq high with interrupts disabled");
      errors++;
    end
    apb_write(12'h040, 32'hFF);
  endtask

  // Link status through the crossing, zero while the link domain is in reset
  task automatic check_status();
    logic [31:0] data;
    @(posedge lclk);
    trn_reg_lstate <= 3'd3;
    trn_reg_tx_width <= 2'd1;
    trn_reg_rx_width <= 2'd2;
    trn_reg_good <= 18'h2ABCD;
    trn_reg_reversed <= 1'b1;
    trn_fec_on <= 1'b1;
    for (int l = 0; l < 16; l++) trn_reg_rx_map[5*l+:5] <= 5'(17 - l);
    pwr_reg_pstate <= 2'd0;
    sbd_up <= 1'b1;
    repeat (12) @(posedge aclk);
    expect_read(12'h00C, {19'd0, 1'b1, 1'b1, 1'b1, 2'd0, 2'd2, 2'd1, 3'd3, 1'b1}, "link status");
    expect_read(12'h010, 32'h2ABCD, "lane status");
    begin
      logic [79:0] map;
      for (int l = 0; l < 16; l++) map[5*l+:5] = 5'(17 - l);
      expect_read(12'h014, {2'd0, map[29:0]}, "rx map 0");
      expect_read(12'h018, {2'd0, map[59:30]}, "rx map 1");
      expect_read(12'h01C, {12'd0, map[79:60]}, "rx map 2");
    end
  endtask

  // LINK_DOWN from the link state alone, with the link domain out of reset.
  // Leaving ACTIVE for RETRAIN or SLEEP is no error, any other state is.
  task automatic check_link_down();
    logic [2:0] next_states[$] = '{3'd4, 3'd5, 3'd0, 3'd2, 3'd1};
    foreach (next_states[i]) begin
      bit is_error = !(next_states[i] inside {3'd4, 3'd5});
      @(posedge lclk);
      trn_reg_lstate <= 3'd3;
      repeat (12) @(posedge aclk);
      @(posedge lclk);
      trn_reg_lstate <= next_states[i];
      repeat (12) @(posedge aclk);
      expect_read(12'h040, is_error ? 32'h04 : 32'h00,
                  $sformatf("error status after ACTIVE to state %0d", next_states[i]));
      if (is_error) expect_read(12'h048, 32'd2, "log of LINK_DOWN");
      apb_write(12'h040, 32'hFF);
    end
  endtask

  // FEC fields of CD_LINK_CFG and CD_LINK_STS
  task automatic check_fec_fields();
    checks++;
    if (reg_trn_fec_en !== 1'b0 || cfg_lt_thresh !== 4'd2) begin
      $display("ERROR FEC_EN %0b and LT_THRESH %0d after reset, expected 0 and 2", reg_trn_fec_en,
               cfg_lt_thresh);
      errors++;
    end
    // FEC_EN in byte 0, the reserved bit 7 beside it, LT_THRESH in byte 1
    apb_write(12'h004, 32'h0000_0040, 4'h1);
    expect_read(12'h004, 32'h0000_0240, "FEC_EN written");
    model[12'h004] = 32'h0000_0240;
    check_link_cfg("FEC_EN written");
    apb_write(12'h004, 32'hFFFF_FFFF, 4'h2);
    expect_read(12'h004, 32'h0000_0F40, "LT_THRESH written with byte 1");
    model[12'h004] = 32'h0000_0F40;
    check_link_cfg("LT_THRESH written with byte 1");
    apb_write(12'h004, 32'h0000_05C0, 4'h3);
    expect_read(12'h004, 32'h0000_0540, "reserved bit 7");
    model[12'h004] = 32'h0000_0540;
    check_link_cfg("LT_THRESH of 5");
    apb_write(12'h004, 32'h0000_0024);
    expect_read(12'h004, 32'h0000_0024, "FEC_EN and LT_THRESH cleared");
    model[12'h004] = 32'h0000_0024;
    check_link_cfg("FEC_EN and LT_THRESH cleared");

    // FEC status follows the mode in force, beside the other status bits
    @(posedge lclk);
    trn_reg_lstate <= 3'd3;
    sbd_up <= 1'b1;
    trn_fec_on <= 1'b1;
    repeat (12) @(posedge aclk);
    expect_read(12'h00C, 32'h0000_1807, "FEC on");
    @(posedge lclk);
    trn_fec_on <= 1'b0;
    repeat (12) @(posedge aclk);
    expect_read(12'h00C, 32'h0000_0807, "FEC off");
    // Leaving ACTIVE for DOWN logs LINK_DOWN, which is cleared here
    @(posedge lclk);
    trn_reg_lstate <= 3'd0;
    repeat (12) @(posedge aclk);
    apb_write(12'h040, 32'hFF);
    model[12'h048] = 32'd2;
  endtask

  // One end of a correction window from cd_fec
  task automatic fec_window(bit window_end, logic [3:0] corrected, bit uncorr);
    @(posedge lclk);
    fec_reg_end <= window_end;
    fec_reg_corrected <= corrected;
    fec_reg_uncorr <= uncorr;
    if (window_end) begin
      cnt_model[12'h20C] += corrected;
      if (uncorr) cnt_model[12'h210]++;
    end
    @(posedge lclk);
    fec_reg_end <= 1'b0;
    fec_reg_corrected <= 4'($urandom);
    fec_reg_uncorr <= 1'($urandom);
  endtask

  // Both FEC counters through a wrap. The counters start a few counts short of
  // the wrap, because 2^32 windows do not fit in a unit test.
  task automatic check_fec_counters();
    expect_read(12'h20C, 32'd0, "CD_FEC_CORR after reset");
    expect_read(12'h210, 32'd0, "CD_FEC_UNCORR after reset");
    fec_window(1'b1, 4'd3, 1'b0);
    fec_window(1'b0, 4'd15, 1'b1);
    fec_window(1'b1, 4'd0, 1'b1);
    fec_window(1'b1, 4'd15, 1'b1);
    expect_read(12'h20C, 32'd18, "CD_FEC_CORR counting");
    expect_read(12'h210, 32'd2, "CD_FEC_UNCORR counting");

    @(negedge lclk);
    u_dut.u_link.link_cnt[39] = 32'hFFFF_FFF6;
    u_dut.u_link.link_cnt[40] = 32'hFFFF_FFFE;
    cnt_model[12'h20C] = 32'hFFFF_FFF6;
    cnt_model[12'h210] = 32'hFFFF_FFFE;
    expect_read(12'h20C, 32'hFFFF_FFF6, "CD_FEC_CORR preloaded");
    expect_read(12'h210, 32'hFFFF_FFFE, "CD_FEC_UNCORR preloaded");
    fec_window(1'b1, 4'd7, 1'b1);
    expect_read(12'h20C, 32'hFFFF_FFFD, "CD_FEC_CORR before its wrap");
    expect_read(12'h210, 32'hFFFF_FFFF, "CD_FEC_UNCORR at its top");
    fec_window(1'b1, 4'd9, 1'b0);
    fec_window(1'b1, 4'd1, 1'b1);
    fec_window(1'b1, 4'd0, 1'b1);
    expect_read(12'h20C, 32'h0000_0007, "CD_FEC_CORR wrapped");
    expect_read(12'h210, 32'h0000_0001, "CD_FEC_UNCORR wrapped");

    // Back to back windows at random
    for (int n = 0; n < 200; n++) begin
      @(posedge lclk);
      fec_reg_end <= 1'($urandom);
      fec_reg_corrected <= 4'($urandom);
      fec_reg_uncorr <= 1'($urandom);
      #1;
      if (fec_reg_end) begin
        cnt_model[12'h20C] += fec_reg_corrected;
        if (fec_reg_uncorr) cnt_model[12'h210]++;
      end
    end
    @(posedge lclk);
    fec_reg_end <= 1'b0;
    repeat (4) @(posedge lclk);
    expect_read(12'h20C, cnt_model[12'h20C], "CD_FEC_CORR after random windows");
    expect_read(12'h210, cnt_model[12'h210], "CD_FEC_UNCORR after random windows");

    // A write leaves a counter as it is
    apb_write(12'h20C, 32'h0);
    apb_write(12'h210, 32'h0);
    expect_read(12'h20C, cnt_model[12'h20C], "CD_FEC_CORR after a write");
    expect_read(12'h210, cnt_model[12'h210], "CD_FEC_UNCORR after a write");
  endtask

  // Remote accesses: our CD_RMT_CTRL out, the partner's requests in
  task automatic sbd_send(logic [MSG_W-1:0] msg);
    int waited = 0;
    @(negedge aclk);
    sbd_reg_valid = 1'b1;
    sbd_reg_msg   = msg;
    @(posedge aclk);
    while (!reg_sbd_ready && waited++ < 100) @(posedge aclk);
    #100;
    sbd_reg_valid = 1'b0;
  endtask

  task automatic sbd_receive(output logic [MSG_W-1:0] msg);
    int waited = 0;
    forever begin
      @(negedge aclk);
      sbd_reg_ready = ($urandom_range(2) != 0);
      @(posedge aclk);
      if (reg_sbd_valid && sbd_reg_ready) begin
        msg = reg_sbd_msg;
        break;
      end
      if (waited++ > 400) begin
        $display("ERROR no message from cd_reg");
        errors++;
        msg = '0;
        break;
      end
    end
    #100;
    sbd_reg_ready = 1'b0;
  endtask

  task automatic check_remote();
    logic [MSG_W-1:0] msg;
    logic [31:0] data;
    // Remote read answered with data
    apb_write(12'h04C, 32'h8000_0123);
    expect_read(12'h04C, 32'h8000_0123, "remote busy");
    sbd_receive(msg);
    if (msg !== {OP_REG_RD, 36'd0, 12'h123}) begin
      $display("ERROR remote read message %h", msg);
      errors++;
    end
    sbd_send({OP_REG_RESP, 15'd0, 1'b0, 32'hA5A5_1234});
    repeat (2) @(posedge aclk);
    expect_read(12'h04C, 32'h0000_0123, "remote done");
    expect_read(12'h054, 32'hA5A5_1234, "remote read data");
    // Remote write answered with an error
    apb_write(12'h050, 32'hDEAD_BEEF);
    apb_write(12'h04C, 32'h8001_0FF0);
    sbd_receive(msg);
    if (msg !== {OP_REG_WR, 32'hDEAD_BEEF, 4'd0, 12'hFF0}) begin
      $display("ERROR remote write message %h", msg);
      errors++;
    end
    sbd_send({OP_REG_RESP, 15'd0, 1'b1, 32'h0});
    repeat (2) @(posedge aclk);
    expect_read(12'h04C, 32'h4001_0FF0, "remote error");
    model[12'h04C] = 32'h4001_0FF0;
    model[12'h050] = 32'hDEAD_BEEF;
    model[12'h054] = 32'h0;
    // Partner reads our ID, writes our IRQ_EN, reads a counter and a hole
    sbd_send({OP_REG_RD, 36'd0, 12'h000});
    sbd_receive(msg);
    if (msg !== {OP_REG_RESP, 15'd0, 1'b0, 32'hCD2D0110}) begin
      $display("ERROR answer to a remote read of CD_ID: %h", msg);
      errors++;
    end
    sbd_send({OP_REG_WR, 32'h0000_00A5, 4'd0, 12'h044});
    sbd_receive(msg);
    if (msg !== {OP_REG_RESP, 15'd0, 1'b0, 32'h0}) begin
      $display("ERROR answer to a remote write: %h", msg);
      errors++;
    end
    model[12'h044] = 32'hA5;
    expect_read(12'h044, 32'hA5, "IRQ_EN written remotely");
    sbd_send({OP_REG_RD, 36'd0, 12'h208});
    sbd_receive(msg);
    if (msg !== {OP_REG_RESP, 15'd0, 1'b0, cnt_model[12'h208]}) begin
      $display("ERROR answer to a remote counter read: %h, expected %0d", msg, cnt_model[12'h208]);
      errors++;
    end
    sbd_send({OP_REG_RD, 36'd0, 12'h5A0});
    sbd_receive(msg);
    if (msg !== {OP_REG_RESP, 15'd0, 1'b1, 32'h0}) begin
      $display("ERROR answer to a remote read of a hole: %h", msg);
      errors++;
    end
    apb_write(12'h044, 32'h0);
    model[12'h044] = 32'h0;
  endtask

  // The partner's RESET as cd_sbd passes it on: one aclk pulse
  task automatic partner_reset_pulse();
    @(negedge aclk);
    sbd_reg_lost = 1'b1;
    @(negedge aclk);
    sbd_reg_lost = 1'b0;
  endtask

  // A remote access whose request the partner took before its reset ends
  // with ERR. One still waiting here goes out as usual after the RESET.
  task automatic check_partner_reset();
    logic [MSG_W-1:0] msg;
    // Read, then write, lost at the partner after it took the request
    apb_write(12'h04C, 32'h8000_0123);
    sbd_receive(msg);
    repeat ($urandom_range(40, 2)) @(posedge aclk);
    partner_reset_pulse();
    repeat (2) @(posedge aclk);
    expect_read(12'h04C, 32'h4000_0123, "remote read ended by the partner's reset");
    expect_read(12'h054, 32'h0, "read data after the partner's reset");
    apb_write(12'h050, 32'h1234_5678);
    apb_write(12'h04C, 32'h8001_0044);
    expect_read(12'h04C, 32'h8001_0044, "remote write busy");
    sbd_receive(msg);
    if (msg !== {OP_REG_WR, 32'h1234_5678, 4'd0, 12'h044}) begin
      $display("ERROR remote write message %h", msg);
      errors++;
    end
    repeat ($urandom_range(40, 2)) @(posedge aclk);
    partner_reset_pulse();
    repeat (2) @(posedge aclk);
    expect_read(12'h04C, 32'h4001_0044, "remote write ended by the partner's reset");

    // The next access works and clears ERR
    apb_write(12'h04C, 32'h8000_0010);
    sbd_receive(msg);
    if (msg !== {OP_REG_RD, 36'd0, 12'h010}) begin
      $display("ERROR remote read message after the reset %h", msg);
      errors++;
    end
    sbd_send({OP_REG_RESP, 15'd0, 1'b0, 32'h0003_FFFF});
    repeat (2) @(posedge aclk);
    expect_read(12'h04C, 32'h0000_0010, "remote read after the partner's reset");
    expect_read(12'h054, 32'h0003_FFFF, "read data after the partner's reset");

    // A RESET before the request has left does not end the access
    apb_write(12'h04C, 32'h8000_0004);
    repeat ($urandom_range(10, 2)) @(posedge aclk);
    partner_reset_pulse();
    expect_read(12'h04C, 32'h8000_0004, "request still waiting at the partner's reset");
    sbd_receive(msg);
    if (msg !== {OP_REG_RD, 36'd0, 12'h004}) begin
      $display("ERROR remote read message sent after the reset %h", msg);
      errors++;
    end
    sbd_send({OP_REG_RESP, 15'd0, 1'b0, 32'h0000_0224});
    repeat (2) @(posedge aclk);
    expect_read(12'h04C, 32'h0000_0004, "remote read sent after the partner's reset");
    expect_read(12'h054, 32'h0000_0224, "its read data");

    // With nothing in flight the RESET changes nothing
    partner_reset_pulse();
    repeat (2) @(posedge aclk);
    expect_read(12'h04C, 32'h0000_0004, "no access at the partner's reset");
  endtask

  // The partner's RESET as cd_sbd passes it on to drop the partner's request
  // and our answer to it
  task automatic flush_pulse();
    @(negedge aclk);
    sbd_reg_flush = 1'b1;
    @(negedge aclk);
    sbd_reg_flush = 1'b0;
  endtask

  // cd_sbd ready for that many cycles, and no message may come
  task automatic expect_quiet(int cycles, string what);
    @(negedge aclk);
    sbd_reg_ready = 1'b1;
    repeat (cycles) begin
      @(posedge aclk);
      if (reg_sbd_valid) begin
        $display("ERROR %s: message %h", what, reg_sbd_msg);
        errors++;
        break;
      end
    end
    checks++;
    #100;
    sbd_reg_ready = 1'b0;
  endtask

  task automatic expect_message(logic [MSG_W-1:0] expected, string what);
    logic [MSG_W-1:0] msg;
    sbd_receive(msg);
    checks++;
    if (msg !== expected) begin
      $display("ERROR %s: message %h, expected %h", what, msg, expected);
      errors++;
    end
  endtask

  // Answers owed at the partner's RESET go nowhere, wherever they wait, and
  // our own request waiting beside them still goes out once
  task automatic check_partner_flush();
    logic [MSG_W-1:0] our_read = {OP_REG_RD, 36'd0, 12'h010};
    // Answer waiting for cd_sbd
    sbd_send({OP_REG_RD, 36'd0, 12'h000});
    repeat (5) @(posedge aclk);
    checks++;
    if (!reg_sbd_valid) begin
      $display("ERROR no answer waiting before the partner's reset");
      errors++;
    end
    flush_pulse();
    expect_quiet(100, "answer waiting at the partner's reset");

    // Answer behind our own request
    apb_write(12'h04C, 32'h8000_0010);
    sbd_send({OP_REG_RD, 36'd0, 12'h000});
    repeat ($urandom_range(6, 2)) @(posedge aclk);
    flush_pulse();
    expect_message(our_read, "our request beside a dropped answer");
    expect_quiet(100, "answer behind our request at the partner's reset");
    sbd_send({OP_REG_RESP, 15'd0, 1'b0, 32'h0000_1111});
    repeat (2) @(posedge aclk);
    expect_read(12'h04C, 32'h0000_0010, "our access beside a dropped answer");
    expect_read(12'h054, 32'h0000_1111, "its read data");

    // Our own request behind the answer
    sbd_send({OP_REG_RD, 36'd0, 12'h000});
    apb_write(12'h04C, 32'h8000_0010);
    flush_pulse();
    expect_message(our_read, "our request behind a dropped answer");
    expect_quiet(100, "answer ahead of our request at the partner's reset");
    sbd_send({OP_REG_RESP, 15'd0, 1'b0, 32'h0000_2222});
    repeat (2) @(posedge aclk);
    expect_read(12'h054, 32'h0000_2222, "read data of our request behind a dropped answer");

    // Counter read caught at any stage, then a plain read and our own counter read
    for (int round = 0; round < 4; round++) begin
      sbd_send({OP_REG_RD, 36'd0, 12'h208});
      repeat ($urandom_range(12)) @(posedge aclk);
      flush_pulse();
      expect_quiet(100, "remote counter read at the partner's reset");
      sbd_send({OP_REG_RD, 36'd0, 12'h000});
      expect_message({OP_REG_RESP, 15'd0, 1'b0, 32'hCD2D0110}, "read after a dropped counter read");
      expect_read(12'h208, cnt_model[12'h208], "CD_WAKES after a dropped remote read");
    end

    // A write taken in the cycle of the RESET is not carried out
    @(negedge aclk);
    sbd_reg_valid = 1'b1;
    sbd_reg_msg   = {OP_REG_WR, 32'h0000_005A, 4'd0, 12'h044};
    sbd_reg_flush = 1'b1;
    @(posedge aclk);
    checks++;
    if (!reg_sbd_ready) begin
      $display("ERROR write at the partner's reset not taken");
      errors++;
    end
    @(negedge aclk);
    sbd_reg_valid = 1'b0;
    sbd_reg_flush = 1'b0;
    expect_quiet(100, "write taken at the partner's reset");
    expect_read(12'h044, model[12'h044], "IRQ_EN after a dropped remote write");

    // And the next request is served
    sbd_send({OP_REG_WR, 32'h0000_00C3, 4'd0, 12'h044});
    expect_message({OP_REG_RESP, 15'd0, 1'b0, 32'h0}, "write after the partner's reset");
    expect_read(12'h044, 32'hC3, "IRQ_EN written after the partner's reset");
    apb_write(12'h044, 32'h0);

    // A read caught at each step from its slot to the message register
    for (int delay = 0; delay < 4; delay++) begin
      sbd_send({OP_REG_RD, 36'd0, 12'h000});
      repeat (delay) @(posedge aclk);
      flush_pulse();
      expect_quiet(100, $sformatf("read caught %0d cycles after it was taken", delay));
    end

    // A write that executes in the cycle of the flush stays written, unanswered
    sbd_send({OP_REG_WR, 32'h0000_0033, 4'd0, 12'h044});
    flush_pulse();
    expect_quiet(100, "write executed in the cycle of the partner's reset");
    expect_read(12'h044, 32'h33, "IRQ_EN written in the cycle of the partner's reset");
    apb_write(12'h044, 32'h0);
  endtask

  // TRAIN and DISABLE into a core clock that is gated
  task automatic expect_core(int trains, int disables, string what);
    checks++;
    if (core_trains != trains || core_disables != disables) begin
      $display("ERROR %s: the core clock took %0d TRAIN and %0d DISABLE, expected %0d and %0d",
               what, core_trains, core_disables, trains, disables);
      errors++;
    end
  endtask

  task automatic set_core_en(logic value);
    @(posedge lclk);
    #100;
    core_en = value;
  endtask

  task automatic sleep_writes(logic [31:0] first, logic [31:0] second, bit two);
    set_core_en(1'b0);
    repeat ($urandom_range(20, 2)) @(posedge aclk);
    apb_write(12'h008, first);
    if (two) begin
      repeat ($urandom_range(40, 0)) @(posedge aclk);
      apb_write(12'h008, second);
    end
    repeat ($urandom_range(500, 50)) @(posedge aclk);
  endtask

  task automatic wake_core();
    set_core_en(1'b1);
    repeat (20) @(posedge aclk);
  endtask

  task automatic check_gated_ctrl();
    int trains;
    int disables;
    int waited;

    // TRAIN written while the gate is closed
    sleep_writes(32'h1, 32'h0, 1'b0);
    expect_core(0, 0, "TRAIN written with the core clock stopped");
    checks++;
    if (cfg_train !== 1'b1) begin
      $display("ERROR cfg_train not held while the core clock is stopped");
      errors++;
    end
    wake_core();
    expect_core(1, 0, "TRAIN after the core clock returns");

    // The gate closes at the edge after the core took a TRAIN, so the core's
    // detector keeps the 1 through the stop, and a TRAIN follows in the stop
    fork
      apb_write(12'h008, 32'h1);
    join_none
    @(posedge lclk iff (cfg_train === 1'b1 && core_en));
    #100;
    core_en = 1'b0;
    wait fork;
    sleep_writes(32'h1, 32'h0, 1'b0);
    expect_core(2, 0, "TRAIN taken as the gate closed");
    wake_core();
    expect_core(3, 0, "second TRAIN after the core clock returns");

    // DISABLE then TRAIN in one stop: both, DISABLE first
    sleep_writes(32'h4, 32'h1, 1'b1);
    expect_core(3, 0, "DISABLE and TRAIN with the core clock stopped");
    wake_core();
    expect_core(4, 1, "DISABLE then TRAIN after the core clock returns");
    checks++;
    if (core_last_train <= core_last_disable) begin
      $display("ERROR TRAIN at core edge %0d, not after DISABLE at %0d", core_last_train,
               core_last_disable);
      errors++;
    end

    // TRAIN then DISABLE in one stop: the DISABLE undoes the TRAIN
    sleep_writes(32'h1, 32'h4, 1'b1);
    wake_core();
    expect_core(4, 2, "TRAIN then DISABLE after the core clock returns");

    // With DISABLE set and taken, TRAIN clears it and DISABLE sets it again
    sleep_writes(32'h1, 32'h4, 1'b1);
    wake_core();
    expect_core(4, 3, "DISABLE written again in one stop");
    apb_write(12'h008, 32'h0);
    repeat (20) @(posedge aclk);
    expect_core(4, 3, "DISABLE cleared");

    // TRAIN writes while the gate opens and closes at random
    trains = core_trains;
    disables = core_disables;
    core_flicker = 1'b1;
    fork
      while (core_flicker) begin
        set_core_en(1'($urandom_range(2) == 0));
        if ($urandom_range(15) == 0) repeat ($urandom_range(200, 20)) @(posedge lclk);
      end
    join_none
    for (int write = 0; write < 30; write++) begin
      apb_write(12'h008, 32'h1);
      waited = 0;
      while (core_trains == trains && waited < 2000) begin
        @(posedge lclk);
        waited++;
      end
      trains++;
      repeat ($urandom_range(30)) @(posedge aclk);
    end
    core_flicker = 1'b0;
    wait fork;
    wake_core();
    expect_core(trains, disables, "TRAIN writes with the gate opening at random");

    // A link reset drops a TRAIN still waiting for the core clock, as cd_trn
    // drops one it has taken
    sleep_writes(32'h1, 32'h0, 1'b0);
    @(negedge aclk);
    lrst_in_n = 1'b0;
    #100;
    core_en = 1'b1;
    @(posedge lnk_in_reset);
    repeat (5) @(posedge aclk);
    lrst_in_n = 1'b1;
    @(negedge lnk_in_reset);
    repeat (20) @(posedge aclk);
    expect_core(trains, disables, "TRAIN written before a link reset");
    apb_write(12'h008, 32'h1);
    repeat (20) @(posedge aclk);
    expect_core(trains + 1, disables, "TRAIN after a link reset");
  endtask

  // Watchdog
  initial begin
    repeat (400000) @(posedge aclk);
    $display("ERROR watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string test_name = "regs";
    logic [31:0] data;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("TEST=%s", test_name));
    void'($urandom(seed));
    $display("tb_cd_reg: test %s seed %0d", test_name, seed);
    build_table();
    model_reset();

    // Assertions wait for the first reset, because flops start from random
    // values and a reset that is already low at time zero has no edge
    $assertoff;
    #500;
    arst_in_n = 1'b0;
    lrst_in_n = 1'b0;
    repeat (4) @(posedge aclk);
    #1300;
    arst_in_n = 1'b1;
    lrst_in_n = 1'b1;
    $asserton;
    wait (lnk_in_reset == 1'b0);
    train_pulses   = 0;
    retrain_pulses = 0;

    if (test_name == "fec") begin
      fec_direct = 1'b1;
      check_fec_fields();
      check_fec_counters();
      check_all("FEC case");

      // Counters kept through a link reset, cleared by the auxiliary reset
      @(negedge aclk);
      lrst_in_n = 1'b0;
      @(posedge lnk_in_reset);
      repeat (5) @(posedge aclk);
      lrst_in_n = 1'b1;
      @(negedge lnk_in_reset);
      apb_write(12'h040, 32'hFF);
      expect_read(12'h20C, cnt_model[12'h20C], "CD_FEC_CORR after link reset");
      expect_read(12'h210, cnt_model[12'h210], "CD_FEC_UNCORR after link reset");
      @(negedge aclk);
      arst_in_n = 1'b0;
      repeat (3) @(posedge aclk);
      arst_in_n = 1'b1;
      @(posedge arst_n);
      wait (lnk_in_reset == 1'b0);
      expect_read(12'h20C, 32'd0, "CD_FEC_CORR after auxiliary reset");
      expect_read(12'h210, 32'd0, "CD_FEC_UNCORR after auxiliary reset");
      expect_read(12'h004, 32'h0000_0224, "CD_LINK_CFG after auxiliary reset");
      checks++;
      if (reg_trn_fec_en !== 1'b0 || cfg_lt_thresh !== 4'd2) begin
        $display("ERROR FEC_EN %0b and LT_THRESH %0d after the auxiliary reset", reg_trn_fec_en,
                 cfg_lt_thresh);
        errors++;
      end
      $display("checks %0d, errors %0d", checks, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    if (test_name == "partner_reset") begin
      check_partner_reset();
      $display("checks %0d, errors %0d", checks, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    if (test_name == "partner_flush") begin
      check_partner_flush();
      $display("checks %0d, errors %0d", checks, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    if (test_name == "gated_ctrl") begin
      check_gated_ctrl();
      $display("checks %0d, errors %0d", checks, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    if (test_name == "link_down") begin
      check_link_down();
      $display("checks %0d, errors %0d", checks, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    // Reset values, holes, writes with strobes
    check_all("reset value");
    check_holes();
    random_writes(60);
    check_link_cfg("after random writes");
    single_writes();

    // TRAIN and RETRAIN pulses, DISABLE level
    apb_write(12'h008, 32'h1);
    apb_write(12'h008, 32'h2);
    apb_write(12'h008, 32'h4);
    repeat (20) @(posedge aclk);
    if (train_pulses != 1 || retrain_pulses != 1 || !cfg_disable) begin
      $display("ERROR link control: train %0d retrain %0d disable %0b", train_pulses,
               retrain_pulses, cfg_disable);
      errors++;
    end
    apb_write(12'h008, 32'h1);
    repeat (20) @(posedge aclk);
    if (train_pulses != 2 || cfg_disable) begin
      $display("ERROR TRAIN after DISABLE: train %0d disable %0b", train_pulses, cfg_disable);
      errors++;
    end
    expect_read(12'h008, 32'h0, "link control reads zero");

    // Counters
    pulses_on = 1'b1;
    repeat ($urandom_range(3000, 1000)) @(posedge lclk);
    pulses_on = 1'b0;
    repeat (10) @(posedge aclk);
    check_all("counters");
    apb_write(12'h040, 32'hFF);
    err_seen = '0;
    expect_read(12'h040, 32'h0, "error status cleared");

    check_errors();
    check_status();

    // Link-domain reset alone: status reads zero, registers and counters stay
    @(negedge aclk);
    lrst_in_n = 1'b0;
    trn_reg_lstate <= 3'd0;
    trn_reg_good <= '0;
    trn_reg_reversed <= 1'b0;
    trn_reg_tx_width <= 2'd0;
    trn_reg_rx_width <= 2'd0;
    trn_reg_rx_map <= '0;
    @(posedge lnk_in_reset);
    expect_read(12'h00C, {20'd0, 1'b1, 11'd0}, "link status in link reset");
    trn_fec_on <= 1'b0;
    expect_read(12'h010, 32'h0, "lane status in link reset");
    expect_read(12'h040, 32'h04, "LINK_DOWN after link reset");
    expect_read(12'h048, 32'd2, "log of LINK_DOWN");
    model[12'h048] = 32'd2;
    apb_write(12'h040, 32'hFF);
    repeat (5) @(posedge aclk);
    sbd_up <= 1'b0;
    lrst_in_n = 1'b1;
    @(negedge lnk_in_reset);
    // First cycle after the link domain leaves reset
    begin
      int count_before;
      count_before = train_pulses;
      apb_write(12'h008, 32'h1);
      repeat (20) @(posedge aclk);
      if (train_pulses != count_before + 1) begin
        $display("ERROR TRAIN right after a link reset gave %0d pulses",
                 train_pulses - count_before);
        errors++;
      end
    end
    check_all("after link reset");
    check_link_cfg("after link reset");

    check_remote();
    check_all("after remote access");

    // Auxiliary reset: everything returns to its reset value, with an APB
    // access already in its access phase in the first cycle after release
    @(negedge aclk);
    arst_in_n = 1'b0;
    repeat (3) @(posedge aclk);
    @(negedge aclk);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'h004;
    @(negedge aclk);
    penable = 1'b1;
    #100;
    if (pready) begin
      $display("ERROR PREADY during reset");
      errors++;
    end
    arst_in_n = 1'b1;
    @(posedge arst_n);
    #100;
    if (!pready || prdata !== 32'h224 || pslverr) begin
      $display("ERROR first access after reset: pready %0b prdata %h", pready, prdata);
      errors++;
    end
    @(posedge aclk);
    #100;
    psel = 1'b0;
    penable = 1'b0;
    model_reset();
    train_pulses   = 0;
    retrain_pulses = 0;
    wait (lnk_in_reset == 1'b0);
    check_all("after auxiliary reset");
    check_link_cfg("after auxiliary reset");

    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
