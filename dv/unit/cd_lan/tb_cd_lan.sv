// Two dies of cd_lan and cd_trn trained against each other through lane
// models and a slow sideband, then carrying random beats both ways

module tb_cd_lan;

  localparam int TRAIN_LIMIT = 20000;
  localparam int WATCHDOG = 400000;
  localparam logic [2:0] M_DATA = 3'd4;

  logic lclk = 1'b0;
  always #1 lclk = ~lclk;

  string test_name = "x16";
  int unsigned seed = 1;
  int errors = 0;
  longint cycle = 0;

  // Per-die controls
  logic rst_a_n = 1'b0;
  logic rst_b_n = 1'b0;
  logic [1:0] width_a = 2'd0;
  logic [1:0] width_b = 2'd0;
  logic spare_a = 1'b1;
  logic spare_b = 1'b1;
  logic train_a = 1'b0;
  logic train_b = 1'b0;
  logic retrain_a = 1'b0;
  logic disable_a = 1'b0;
  logic tx_on_a = 1'b1;
  logic tx_on_b = 1'b1;
  logic sleep = 1'b0;
  logic clk_en_a = 1'b1;
  logic clk_en_b = 1'b1;
  logic tag_force_a = 1'b0;
  logic [1:0] tag_a = 2'd0;
  logic run_force_a = 1'b0;
  logic [1:0] run_a = 2'd0;
  logic wlm_b = 1'b0;
  logic [1:0] wlm_width_b = 2'd0;
  bit go_a = 1'b0;
  bit go_b = 1'b0;

  // Lane model settings
  int skew_ab[18];
  int skew_ba[18];
  logic rev_ab = 1'b0;
  logic rev_ba = 1'b0;
  int dead_ab = -1;
  int dead_ba = -1;
  int drop_ab = -1;
  int drop_ba = -1;
  int drop2_ab = -1;
  logic lanes_off_ab = 1'b0;

  // Die ports
  logic [575:0] tx_a, tx_b, rx_a, rx_b, raw_a, raw_b;
  logic [17:0] eidle_a, eidle_b;
  logic val_a = 1'b0, val_b = 1'b0;
  logic [511:0] dat_a = '0, dat_b = '0;
  logic rdy_a, rdy_b, rv_a, rv_b;
  logic [511:0] rd_a, rd_b;
  logic sbv_a, sbv_b, sbr_a, sbr_b, tsv_a, tsv_b, tsr_a, tsr_b;
  logic [53:0] sbm_a, sbm_b, tsm_a, tsm_b;
  logic up_a, up_b, init_a, init_b;
  logic [2:0] mode_a, mode_b, lstate_a, lstate_b;
  logic [79:0] txmap_a, txmap_b, rxmap_a, rxmap_b;
  logic [1:0] txw_a, txw_b, rxw_a, rxw_b;
  logic [17:0] good_a, good_b, lerr_a, lerr_b;
  logic rev_seen_a, rev_seen_b, rtev_a, rtev_b;
  logic [2:0] rxmode_a, rxmode_b;
  logic dsk_a, dsk_b;
  logic fec_a = 1'b0;
  logic fec_b = 1'b0;
  logic [3:0] thresh_a = 4'd2;
  logic [3:0] thresh_b = 4'd2;
  logic dmode_a, dmode_b;
  logic fec_on_a, fec_on_b;

  tb_cd_lan_die u_die_a (
      .lclk(lclk),
      .lrst_n(rst_a_n),
      .tx_clk_en(clk_en_a),
      .tx_on(tx_on_a),
      .sleep(sleep),
      .tag_force(tag_force_a),
      .tag_width(tag_a),
      .run_force(run_force_a),
      .run_width(run_a),
      .wlm_valid(1'b0),
      .wlm_width(2'd0),
      .phy_tx_data(tx_a),
      .phy_rx_data(rx_a),
      .phy_rx_eidle(eidle_a),
      .rtx_lan_valid(val_a),
      .rtx_lan_data(dat_a),
      .lan_rtx_ready(rdy_a),
      .lan_rtx_valid(rv_a),
      .lan_rtx_data(rd_a),
      .sbd_trn_valid(sbv_a),
      .sbd_trn_msg(sbm_a),
      .trn_sbd_ready(sbr_a),
      .trn_sbd_valid(tsv_a),
      .trn_sbd_msg(tsm_a),
      .sbd_trn_ready(tsr_a),
      .cfg_width(width_a),
      .cfg_spare_en(spare_a),
      .cfg_auto_train(1'b1),
      .cfg_train(train_a),
      .cfg_retrain(retrain_a),
      .cfg_disable(disable_a),
      .trn_link_up(up_a),
      .trn_link_init(init_a),
      .tx_mode(mode_a),
      .rx_mode(rxmode_a),
      .tx_map(txmap_a),
      .rx_map(rxmap_a),
      .tx_width(txw_a),
      .rx_width(rxw_a),
      .lstate(lstate_a),
      .good(good_a),
      .reversed(rev_seen_a),
      .retrain_evt(rtev_a),
      .fec_en(fec_a),
      .lt_thresh(thresh_a),
      .lane_err(lerr_a),
      .deskew_ok(dsk_a),
      .data_mode(dmode_a),
      .fec_on(fec_on_a)
  );

  tb_cd_lan_die u_die_b (
      .lclk(lclk),
      .lrst_n(rst_b_n),
      .tx_clk_en(clk_en_b),
      .tx_on(tx_on_b),
      .sleep(sleep),
      .tag_force(1'b0),
      .tag_width(2'd0),
      .run_force(1'b0),
      .run_width(2'd0),
      .wlm_valid(wlm_b),
      .wlm_width(wlm_width_b),
      .phy_tx_data(tx_b),
      .phy_rx_data(rx_b),
      .phy_rx_eidle(eidle_b),
      .rtx_lan_valid(val_b),
      .rtx_lan_data(dat_b),
      .lan_rtx_ready(rdy_b),
      .lan_rtx_valid(rv_b),
      .lan_rtx_data(rd_b),
      .sbd_trn_valid(sbv_b),
      .sbd_trn_msg(sbm_b),
      .trn_sbd_ready(sbr_b),
      .trn_sbd_valid(tsv_b),
      .trn_sbd_msg(tsm_b),
      .sbd_trn_ready(tsr_b),
      .cfg_width(width_b),
      .cfg_spare_en(spare_b),
      .cfg_auto_train(1'b1),
      .cfg_train(train_b),
      .cfg_retrain(1'b0),
      .cfg_disable(1'b0),
      .trn_link_up(up_b),
      .trn_link_init(init_b),
      .tx_mode(mode_b),
      .rx_mode(rxmode_b),
      .tx_map(txmap_b),
      .rx_map(rxmap_b),
      .tx_width(txw_b),
      .rx_width(rxw_b),
      .lstate(lstate_b),
      .good(good_b),
      .reversed(rev_seen_b),
      .retrain_evt(rtev_b),
      .fec_en(fec_b),
      .lt_thresh(thresh_b),
      .lane_err(lerr_b),
      .deskew_ok(dsk_b),
      .data_mode(dmode_b),
      .fec_on(fec_on_b)
  );

  tb_cd_lan_wire u_wire_ab (
      .lclk(lclk),
      .tx_data(tx_a),
      .skew(skew_ab),
      .reverse(rev_ab),
      .dead_lane(dead_ab),
      .tx_idle(lanes_off_ab),
      .rx_data(raw_b),
      .rx_eidle(eidle_b)
  );

  tb_cd_lan_inj u_inj_b (
      .lclk(lclk),
      .in_data(raw_b),
      .in_eidle(eidle_b),
      .out_data(rx_b)
  );

  tb_cd_lan_wire u_wire_ba (
      .lclk(lclk),
      .tx_data(tx_b),
      .skew(skew_ba),
      .reverse(rev_ba),
      .dead_lane(dead_ba),
      .tx_idle(1'b0),
      .rx_data(raw_a),
      .rx_eidle(eidle_a)
  );

  tb_cd_lan_inj u_inj_a (
      .lclk(lclk),
      .in_data(raw_a),
      .in_eidle(eidle_a),
      .out_data(rx_a)
  );

  tb_cd_lan_sb u_sb_ab (
      .lclk(lclk),
      .rst_n(rst_a_n),
      .in_valid(tsv_a),
      .in_msg(tsm_a),
      .in_ready(tsr_a),
      .out_valid(sbv_b),
      .out_msg(sbm_b),
      .out_ready(sbr_b)
  );

  tb_cd_lan_sb u_sb_ba (
      .lclk(lclk),
      .rst_n(rst_b_n),
      .in_valid(tsv_b),
      .in_msg(tsm_b),
      .in_ready(tsr_b),
      .out_valid(sbv_a),
      .out_msg(sbm_a),
      .out_ready(sbr_a)
  );

  // Expected maps, computed from the lane model settings
  int exp_map_ab[16];
  int exp_map_ba[16];
  int exp_lanes_ab = 16;
  int exp_lanes_ba = 16;
  int exp_code_ab;
  int exp_code_ba;
  int mon_checks_a, mon_errors_a, mon_checks_b, mon_errors_b;

  tb_cd_lan_mon u_mon_a (
      .lclk(lclk),
      .rst_n(rst_a_n),
      .phy_tx_data(tx_a),
      .ready(rdy_a),
      .valid(val_a),
      .data(dat_a),
      .tx_mode(mode_a),
      .tx_on(tx_on_a),
      .exp_map(exp_map_ab),
      .exp_lanes(exp_lanes_ab),
      .checks(mon_checks_a),
      .errors(mon_errors_a)
  );

  tb_cd_lan_mon u_mon_b (
      .lclk(lclk),
      .rst_n(rst_b_n),
      .phy_tx_data(tx_b),
      .ready(rdy_b),
      .valid(val_b),
      .data(dat_b),
      .tx_mode(mode_b),
      .tx_on(tx_on_b),
      .exp_map(exp_map_ba),
      .exp_lanes(exp_lanes_ba),
      .checks(mon_checks_b),
      .errors(mon_errors_b)
  );

  // Deskew timing of each receiver
  int dsk_checks_a, dsk_errors_a, dsk_checks_b, dsk_errors_b;

  tb_cd_lan_dsk u_dsk_a (
      .lclk(lclk),
      .rst_n(rst_a_n),
      .rx_mode(rxmode_a),
      .rx_map(rxmap_a),
      .rx_width(rxw_a),
      .phy_rx_data(rx_a),
      .deskew_ok(dsk_a),
      .checks(dsk_checks_a),
      .errors(dsk_errors_a)
  );

  tb_cd_lan_dsk u_dsk_b (
      .lclk(lclk),
      .rst_n(rst_b_n),
      .rx_mode(rxmode_b),
      .rx_map(rxmap_b),
      .rx_width(rxw_b),
      .phy_rx_data(rx_b),
      .deskew_ok(dsk_b),
      .checks(dsk_checks_b),
      .errors(dsk_errors_b)
  );

  // ALIGN lock of every receive lane against the reference rule
  int lock_checks_a, lock_errors_a, lock_checks_b, lock_errors_b;

  tb_cd_lan_lock u_lock_a (
      .lclk(lclk),
      .rst_n(rst_a_n),
      .fec_on(fec_on_a),
      .rx_mode(rxmode_a),
      .phy_rx_data(rx_a),
      .align_ok(u_die_a.align_ok),
      .checks(lock_checks_a),
      .errors(lock_errors_a)
  );

  tb_cd_lan_lock u_lock_b (
      .lclk(lclk),
      .rst_n(rst_b_n),
      .fec_on(fec_on_b),
      .rx_mode(rxmode_b),
      .phy_rx_data(rx_b),
      .align_ok(u_die_b.align_ok),
      .checks(lock_checks_b),
      .errors(lock_errors_b)
  );

  // Cycles from the first MARKER words at R2 to the first deskew_ok
  longint deskew_took_a = -1, deskew_took_b = -1;
  always @(posedge dsk_a) if (deskew_took_a < 0) deskew_took_a = u_dsk_a.cycle - u_dsk_a.first;
  always @(posedge dsk_b) if (deskew_took_b < 0) deskew_took_b = u_dsk_b.cycle - u_dsk_b.first;

  // Lane errors per receive lane, deskew restarts and training starts
  int lerr_cnt_a[18];
  int lerr_cnt_b[18];
  int restarts_a = 0, restarts_b = 0, aligns_a = 0, aligns_b = 0, snaps_a = 0, snaps_b = 0;
  logic [2:0] ds_step_a, ds_step_b, rxmode_a_d, rxmode_b_d;

  always @(posedge lclk) begin
    for (int q = 0; q < 18; q++) begin
      if (rst_a_n && lerr_a[q]) lerr_cnt_a[q]++;
      if (rst_b_n && lerr_b[q]) lerr_cnt_b[q]++;
    end
    ds_step_a  <= u_die_a.u_lan.u_rx.ds_step;
    ds_step_b  <= u_die_b.u_lan.u_rx.ds_step;
    rxmode_a_d <= rxmode_a;
    rxmode_b_d <= rxmode_b;
    if (rst_a_n && ds_step_a == 3'd5 && u_die_a.u_lan.u_rx.ds_step == 3'd0) restarts_a++;
    if (rst_a_n && ds_step_a == 3'd0 && u_die_a.u_lan.u_rx.ds_step == 3'd1) snaps_a++;
    if (rst_b_n && ds_step_b == 3'd0 && u_die_b.u_lan.u_rx.ds_step == 3'd1) snaps_b++;
    if (rst_b_n && ds_step_b == 3'd5 && u_die_b.u_lan.u_rx.ds_step == 3'd0) restarts_b++;
    if (rst_a_n && rxmode_a == 3'd1 && rxmode_a_d != 3'd1) aligns_a++;
    if (rst_b_n && rxmode_b == 3'd1 && rxmode_b_d != 3'd1) aligns_b++;
  end

  // Lane error totals against the expected ones, every other lane clean
  task automatic check_lane_errors(string what, int want_a[18], int want_b[18]);
    for (int q = 0; q < 18; q++) begin
      if (lerr_cnt_a[q] != want_a[q] || lerr_cnt_b[q] != want_b[q]) begin
        errors++;
        $display("ERROR %s: receive lane %0d lane errors A %0d B %0d, expected %0d %0d", what, q,
                 lerr_cnt_a[q], lerr_cnt_b[q], want_a[q], want_b[q]);
      end
    end
  endtask

  // Data mode end at B on a STANDBY entry, from the first zero word of every
  // active lane at its PHY port
  bit zero_watch = 1'b0;
  longint zero_first[16];
  longint zero_fall;

  always @(posedge lclk) begin
    if (zero_watch) begin
      for (int l = 0; l < 16; l++) begin
        int q;
        q = int'(rxmap_b[5*l+:5]);
        if (l < exp_lanes_ab && zero_first[l] < 0 && q < 18 && raw_b[32*q+:32] == '0) begin
          zero_first[l] = cycle;
        end
      end
      if (!dmode_b && zero_fall < 0) zero_fall = cycle;
    end
  end

  function automatic void plan_map(input int dead, input bit spare, input int limit,
                                   output int map[16], output int lanes, output int code,
                                   input int dead2 = -1);
    int count;
    int fit;
    count = 0;
    for (int l = 0; l < 16; l++) map[l] = 31;
    for (int p = 0; p < 18; p++) begin
      if (p != dead && p != dead2 && (p < 16 || spare) && count < 16) begin
        map[count] = p;
        count++;
      end
    end
    fit   = (count >= 16) ? 0 : (count >= 8) ? 1 : 2;
    code  = (limit > fit) ? limit : fit;
    lanes = 16 >> code;
    for (int l = lanes; l < 16; l++) map[l] = 31;
  endfunction

  // Traffic sources
  logic [511:0] exp_ab[$];
  logic [511:0] exp_ba[$];
  int sent_ab = 0, sent_ba = 0, got_ab = 0, got_ba = 0, idle_ab = 0, idle_ba = 0;

  function automatic logic [511:0] random_beat();
    logic [511:0] b;
    for (int i = 0; i < 16; i++) b[32*i+:32] = $urandom;
    b[7:0] = 8'($urandom_range(255, 1));
    return b;
  endfunction

  always @(posedge lclk) begin
    cycle <= cycle + 1;
    if (val_a && rdy_a) begin
      exp_ab.push_back(dat_a);
      sent_ab++;
    end
    // Like cd_rtx, a source offers beats only while its link is up
    if (!val_a || rdy_a || !up_a) begin
      val_a <= go_a && up_a && ($urandom_range(3) != 0);
      dat_a <= random_beat();
    end
    if (val_b && rdy_b) begin
      exp_ba.push_back(dat_b);
      sent_ba++;
    end
    if (!val_b || rdy_b || !up_b) begin
      val_b <= go_b && up_b && ($urandom_range(3) != 0);
      dat_b <= random_beat();
    end
  end

  // Receive scoreboards: non-zero beats arrive in order and unchanged
  // A beat built from zero words that were not recognised is a stray, which
  // the bad_zero case counts rather than fails
  bit strays_ok = 1'b0;
  bit strays_single = 1'b0;
  int strays_b = 0;

  always @(posedge lclk) begin
    if (rv_b && rst_b_n) begin
      if (rd_b == '0) idle_ab++;
      else if (strays_ok && exp_ab.size() == 0) begin
        strays_b++;
        if (strays_single && $countones(rd_b) != 1) begin
          errors++;
          $display("ERROR stray beat at die B %0t with %0d bits set", $time, $countones(rd_b));
        end
      end
      else if (exp_ab.size() == 0) begin
        errors++;
        $display("ERROR unexpected beat at die B %0t: %0h", $time, rd_b[63:0]);
      end else if (rd_b != exp_ab[0]) begin
        errors++;
        $display("ERROR beat A->B mismatch at %0t: got %0h expected %0h", $time, rd_b[63:0],
                 exp_ab[0][63:0]);
        void'(exp_ab.pop_front());
      end else begin
        void'(exp_ab.pop_front());
        got_ab++;
      end
    end
    if (rv_a && rst_a_n) begin
      if (rd_a == '0) idle_ba++;
      else if (exp_ba.size() == 0) begin
        errors++;
        $display("ERROR unexpected beat at die A %0t: %0h", $time, rd_a[63:0]);
      end else if (rd_a != exp_ba[0]) begin
        errors++;
        $display("ERROR beat B->A mismatch at %0t: got %0h expected %0h", $time, rd_a[63:0],
                 exp_ba[0][63:0]);
        void'(exp_ba.pop_front());
      end else begin
        void'(exp_ba.pop_front());
        got_ba++;
      end
    end
  end

  // A new session starts when the sending die comes up; beats of the old one
  // that were still on the lanes at a link loss may be lost
  always @(posedge up_a) exp_ab.delete();
  always @(posedge up_b) exp_ba.delete();

  // Link drops once the case has started watching
  bit link_watch = 1'b0;
  int link_drops = 0;
  always @(posedge lclk) begin
    if (link_watch && !(up_a && up_b && dmode_b)) begin
      link_drops++;
      if (link_drops == 1) $display("ERROR link or data mode lost at %0t", $time);
    end
  end

  // Link-init pulses
  int init_cnt_a = 0, init_cnt_b = 0;
  always @(posedge lclk) begin
    if (init_a && rst_a_n) init_cnt_a++;
    if (init_b && rst_b_n) init_cnt_b++;
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge lclk);
  endtask

  task automatic pulse(ref logic sig);
    @(posedge lclk);
    sig <= 1'b1;
    @(posedge lclk);
    sig <= 1'b0;
  endtask

  // Wait for both links and check the maps
  task automatic wait_trained(string what);
    longint start;
    start = cycle;
    while (!(up_a && up_b) && cycle - start < 3 * TRAIN_LIMIT) @(posedge lclk);
    if (!(up_a && up_b)) begin
      errors++;
      $display("ERROR %s: link not up after %0d cycles (lstate %0d %0d)", what, cycle - start,
               lstate_a, lstate_b);
      return;
    end
    $display("%s: link up after %0d cycles", what, cycle - start);
    if (cycle - start > TRAIN_LIMIT) begin
      errors++;
      $display("ERROR %s: training took %0d cycles, limit %0d", what, cycle - start, TRAIN_LIMIT);
    end
    check_maps(what);
  endtask

  task automatic check_dir(string what, logic [79:0] txmap, logic [1:0] txw, logic [79:0] rxmap,
                           logic [1:0] rxw, logic [17:0] good, logic rev_seen, int map[16],
                           int code, int dead, logic rev, input int dead2 = -1);
    for (int l = 0; l < 16; l++) begin
      int want_rx;
      want_rx = (map[l] == 31) ? 31 : rev ? 17 - map[l] : map[l];
      if (txmap[5*l+:5] != 5'(map[l]) || rxmap[5*l+:5] != 5'(want_rx)) begin
        errors++;
        $display("ERROR %s: logical lane %0d tx %0d rx %0d, expected tx %0d rx %0d", what, l,
                 txmap[5*l+:5], rxmap[5*l+:5], map[l], want_rx);
      end
    end
    if (txw != 2'(code) || rxw != 2'(code)) begin
      errors++;
      $display("ERROR %s: width tx %0d rx %0d expected %0d", what, txw, rxw, code);
    end
    for (int q = 0; q < 18; q++) begin
      int p;
      p = rev ? 17 - q : q;
      if (good[q] != (p != dead && p != dead2)) begin
        errors++;
        $display("ERROR %s: receive lane %0d good %0b", what, q, good[q]);
      end
    end
    if (rev_seen != rev) begin
      errors++;
      $display("ERROR %s: reversal seen %0b expected %0b", what, rev_seen, rev);
    end
  endtask

  task automatic check_maps(string what);
    check_dir({what, " A->B"}, txmap_a, txw_a, rxmap_b, rxw_b, good_b, rev_seen_b, exp_map_ab,
              exp_code_ab, drop_ab, rev_ab, drop2_ab);
    check_dir({what, " B->A"}, txmap_b, txw_b, rxmap_a, rxw_a, good_a, rev_seen_a, exp_map_ba,
              exp_code_ba, drop_ba, rev_ba);
    // Lanes above the width stay in electrical idle until a widening wakes
    // them, so a freshly trained link runs exactly its own width
    if (u_die_a.tx_run_width != 2'(exp_code_ab) || u_die_b.tx_run_width != 2'(exp_code_ba)) begin
      errors++;
      $display("ERROR %s: running widths %0d %0d, expected %0d %0d", what, u_die_a.tx_run_width,
               u_die_b.tx_run_width, exp_code_ab, exp_code_ba);
    end
  endtask

  task automatic traffic(int n);
    go_a = 1'b1;
    go_b = 1'b1;
    wait_cycles(n);
  endtask

  task automatic drain(string what);
    go_a = 1'b0;
    go_b = 1'b0;
    wait_cycles(200);
    if (exp_ab.size() != 0 || exp_ba.size() != 0) begin
      errors++;
      $display("ERROR %s: %0d A->B and %0d B->A beats never arrived", what, exp_ab.size(),
               exp_ba.size());
    end
  endtask

  // Test inputs drawn for the cases with bit errors
  bit fec = 1'b0;
  int lt = 2;
  int lt_lane_a = 0;
  int lt_lane_b = 0;
  int broken = -1;
  int align_lanes[4];
  int marker_lanes[3];

  localparam int K_ALIGN = 0;
  localparam int K_MARKER = 1;
  localparam int K_SYNC = 2;
  localparam int K_ZERO = 3;

  function automatic logic [127:0] block_positions(int n);
    logic [127:0] positions;
    positions = '0;
    while ($countones(positions) < n) positions[$urandom_range(127, 1)] = 1'b1;
    return positions;
  endfunction

  task automatic wait_mode(ref logic [2:0] mode, input logic [2:0] want);
    while (mode != want) @(posedge lclk);
  endtask

  // Receive lane of a random active logical lane at B
  function automatic int active_lane_b(int not_a = -1, int not_b = -1);
    int q;
    do q = int'(rxmap_b[5*$urandom_range(exp_lanes_ab - 1)+:5]); while (q == not_a || q == not_b);
    return q;
  endfunction

  // A bit outside the count field, which only the deskew check compares
  function automatic logic [31:0] marker_bit();
    int b;
    b = $urandom_range(23);
    return 32'h1 << ((b < 8) ? b : b + 8);
  endfunction

  // Flips during training, run beside it
  task automatic inject_training();
    case (test_name)
      "bad_align": begin
        for (int i = 0; i < 4; i++) begin
          bit fresh;
          do begin
            align_lanes[i] = $urandom_range(17);
            fresh = 1'b1;
            for (int j = 0; j < i; j++) if (align_lanes[j] == align_lanes[i]) fresh = 1'b0;
          end while (!fresh);
        end
        wait_mode(rxmode_b, 3'd1);
        u_inj_b.arm(0, align_lanes[0], K_ALIGN, 3, 1, u_inj_b.one_bit(1'b0));
        u_inj_b.arm(1, align_lanes[1], K_ALIGN, 2, 2, u_inj_b.one_bit(1'b0));
        while (!(u_die_b.align_ok[align_lanes[2]] && u_die_b.align_ok[align_lanes[3]])) begin
          @(posedge lclk);
        end
        u_inj_b.arm(2, align_lanes[2], K_ALIGN, 1, 1, u_inj_b.one_bit(1'b1));
        u_inj_b.arm(3, align_lanes[3], K_ALIGN, 1, 2, u_inj_b.one_bit(1'b1));
      end
      "bad_marker": begin
        while (u_die_b.u_lan.u_rx.ds_step != 3'd5) @(posedge lclk);
        marker_lanes[0] = active_lane_b();
        u_inj_b.arm(0, marker_lanes[0], K_MARKER, 0, 1, u_inj_b.one_bit(1'b0));
        while (!dsk_b) @(posedge lclk);
        wait_cycles(2);
        marker_lanes[1] = active_lane_b();
        marker_lanes[2] = active_lane_b(marker_lanes[1]);
        u_inj_b.arm(1, marker_lanes[1], K_MARKER, 0, 1, marker_bit());
        u_inj_b.arm(2, marker_lanes[2], K_MARKER, 0, 2, marker_bit());
      end
      // The first MARKER word of the latest lane to B is the one whose count
      // the receiver takes. By seed modulo 3 the flip is in count bit 0, 7
      // or 1, which on the first training gives a delay beyond four words, a
      // skew out of range or a wrong delay that the check catches.
      "marker_count": begin
        int latest;
        latest = -1;
        for (int l = 0; l < exp_lanes_ab; l++) begin
          if (latest < 0 || skew_ab[exp_map_ab[l]] > skew_ab[latest]) latest = exp_map_ab[l];
        end
        marker_lanes[0] = rev_ab ? 17 - latest : latest;
        u_inj_b.arm(0, marker_lanes[0], K_MARKER, 0, 1, 32'h100 << ((seed % 3 == 0) ? 0 : (seed % 3 == 1) ? 7 : 1));
      end
      "bad_sync": begin
        wait_mode(rxmode_b, 3'd3);
        u_inj_b.arm(0, active_lane_b(), K_SYNC, 0, 1, u_inj_b.one_bit(1'b0));
      end
      "bad_ltest": begin
        fork
          begin
            wait_mode(rxmode_b, 3'd2);
            wait_cycles(2);
            u_inj_b.arm_block(0, lt_lane_b, block_positions(lt));
          end
          begin
            wait_mode(rxmode_a, 3'd2);
            wait_cycles(2);
            u_inj_a.arm_block(0, lt_lane_a, block_positions(lt + 1));
          end
        join
      end
      // Noise on each lane up to its first SYNC word, because the unit bench
      // has no FEC to correct the beats
      "noisy": begin
        u_inj_a.quiet_at_sync = 1'b1;
        u_inj_b.quiet_at_sync = 1'b1;
        for (int q = 0; q < 18; q++) begin
          u_inj_a.rate[q] = 3.0e-5;
          u_inj_b.rate[q] = 3.0e-5;
        end
        u_inj_b.rate[rev_ab ? 17 - broken : broken] = 1.0e-2;
        fork
          begin
            wait_mode(rxmode_b, 3'd4);
            for (int q = 0; q < 18; q++) u_inj_b.rate[q] = 0.0;
          end
          begin
            wait_mode(rxmode_a, 3'd4);
            for (int q = 0; q < 18; q++) u_inj_a.rate[q] = 0.0;
          end
        join
      end
      default: ;
    endcase
  endtask

  // Every armed flip must have hit its words
  task automatic check_fired(string what, int r, int want, bit at_b = 1'b1);
    int got;
    got = at_b ? u_inj_b.req_fired[r] : u_inj_a.req_fired[r];
    if (got != want) begin
      errors++;
      $display("ERROR %s: flip %0d hit %0d words, expected %0d", what, r, got, want);
    end
  endtask

  // Expected outcome of each case with bit errors, with FEC on and off
  task automatic check_outcome();
    int want_a[18];
    int want_b[18];
    for (int q = 0; q < 18; q++) begin
      want_a[q] = 0;
      want_b[q] = 0;
    end
    case (test_name)
      "bad_align": begin
        check_fired("bad_align", 0, 1);
        check_fired("bad_align", 1, 2);
        check_fired("bad_align", 2, 1);
        check_fired("bad_align", 3, 2);
        want_b[align_lanes[2]] = fec ? 0 : 1;
        want_b[align_lanes[3]] = fec ? 1 : 2;
        check_lane_errors("bad_align", want_a, want_b);
      end
      "bad_marker": begin
        check_fired("bad_marker", 0, 1);
        check_fired("bad_marker", 1, 1);
        check_fired("bad_marker", 2, 2);
        if (restarts_b != (fec ? 0 : 1) || restarts_a != 0) begin
          errors++;
          $display("ERROR deskew restarts %0d %0d, expected 0 %0d", restarts_a, restarts_b,
                   fec ? 0 : 1);
        end
        want_b[marker_lanes[1]] = fec ? 0 : 1;
        want_b[marker_lanes[2]] = fec ? 1 : 2;
        check_lane_errors("bad_marker", want_a, want_b);
      end
      "marker_count": begin
        check_fired("marker_count", 0, 1);
        $display("marker_count: flip of mask %08h on receive lane %0d, deskew took %0d cycles at A and %0d at B",
                 u_inj_b.req_mask[0], marker_lanes[0], deskew_took_a, deskew_took_b);
        if (snaps_a != 1 || snaps_b != 2 || aligns_a != 1 || aligns_b != 1) begin
          errors++;
          $display("ERROR counts taken %0d times at A and %0d at B, %0d %0d trainings", snaps_a,
                   snaps_b, aligns_a, aligns_b);
        end
        check_lane_errors("marker_count", want_a, want_b);
      end
      "bad_sync": begin
        check_fired("bad_sync", 0, 1);
        if (fec && (aligns_a != 1 || aligns_b != 1)) begin
          errors++;
          $display("ERROR %0d %0d trainings with a bad SYNC word and FEC on", aligns_a, aligns_b);
        end
      end
      "bad_ltest": begin
        check_fired("bad_ltest B", 0, lt);
        check_fired("bad_ltest A", 0, lt + 1, 1'b0);
        want_b[lt_lane_b] = fec ? 0 : lt + 1;
        want_a[lt_lane_a] = fec ? 2 : lt + 2;
        check_lane_errors("bad_ltest", want_a, want_b);
      end
      "width_flip": begin
        for (int r = 0; r < 6; r++) check_fired("width_flip", r, 1);
        $display("width_flip: %0d stray beats at B", strays_b);
        if (strays_b > 6 || aligns_a != 1 || aligns_b != 1) begin
          errors++;
          $display("ERROR %0d stray beats, %0d %0d trainings", strays_b, aligns_a, aligns_b);
        end
      end
      "noisy": begin
        $display("noise: %0d bit errors at A, %0d at B", u_inj_a.noise_bits, u_inj_b.noise_bits);
        if (aligns_a != 1 || aligns_b != 1) begin
          errors++;
          $display("ERROR %0d %0d trainings under noise", aligns_a, aligns_b);
        end
      end
      default: ;
    endcase
  endtask

  initial begin
    int limit;
    int first_inits = 1;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    fec = $test$plusargs("FEC");
    fec_a = fec;
    fec_b = fec;
    for (int p = 0; p < 18; p++) begin
      skew_ab[p] = $urandom_range(4);
      skew_ba[p] = $urandom_range(4);
    end
    // Always include the full four words of skew somewhere
    skew_ab[$urandom_range(17)] = 0;
    skew_ab[$urandom_range(17)] = 4;
    skew_ba[$urandom_range(17)] = 0;
    skew_ba[$urandom_range(17)] = 4;
    rev_ab = 1'($urandom_range(1));
    rev_ba = 1'($urandom_range(1));

    case (test_name)
      "x16": ;
      "dead": begin
        dead_ab = $urandom_range(17);
        dead_ba = $urandom_range(17);
      end
      "nospare": begin
        spare_b = 1'b0;
        dead_ab = $urandom_range(15);
      end
      "x8": begin
        width_b = 2'd1;
        dead_ba = $urandom_range(17);
      end
      "x4": begin
        width_a = 2'd2;
        dead_ab = $urandom_range(17);
      end
      "retrain", "reset", "standby", "standby_eidle": dead_ab = $urandom_range(17);
      "width": dead_ba = $urandom_range(17);
      "sleep_dead": ;
      "bad_align", "bad_marker", "bad_sync", "bad_zero", "marker_count": ;
      "width_flip": dead_ab = $urandom_range(17);
      // Receive lane lt_lane_b at B gets lt bad words in one block and
      // lt_lane_a at A one more
      "bad_ltest": begin
        lt = $urandom_range(4, 1);
        thresh_a = 4'(lt);
        thresh_b = 4'(lt);
        lt_lane_a = $urandom_range(17);
        lt_lane_b = $urandom_range(17);
        drop_ba = rev_ba ? 17 - lt_lane_a : lt_lane_a;
        if (!fec) drop_ab = rev_ab ? 17 - lt_lane_b : lt_lane_b;
      end
      "noisy": begin
        dead_ab = $urandom_range(17);
        dead_ba = $urandom_range(17);
        do broken = $urandom_range(17); while (broken == dead_ab);
        drop2_ab = broken;
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        $display("TEST FAILED");
        $finish;
      end
    endcase

    if (drop_ab < 0) drop_ab = dead_ab;
    if (drop_ba < 0) drop_ba = dead_ba;
    limit = (width_a > width_b) ? width_a : width_b;
    plan_map(drop_ab, spare_a & spare_b, limit, exp_map_ab, exp_lanes_ab, exp_code_ab, drop2_ab);
    plan_map(drop_ba, spare_a & spare_b, limit, exp_map_ba, exp_lanes_ba, exp_code_ba);
    $display("test %s seed %0d: reverse %0b/%0b dead %0d/%0d width x%0d/x%0d FEC %0b", test_name,
             seed, rev_ab, rev_ba, dead_ab, dead_ba, exp_lanes_ab, exp_lanes_ba, fec);

    #1;
    rst_a_n = 1'b0;
    rst_b_n = 1'b0;
    wait_cycles(5);
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;
    wait_cycles(20);
    fork
      inject_training();
    join_none
    pulse(train_a);
    // A SYNC that B misses with FEC off leaves B waiting until its step
    // timeout, and the link comes up from a second training
    if (test_name == "bad_sync" && !fec) begin
      first_inits = 2;
      while (!(up_a && up_b && aligns_b >= 2) && cycle < 3 * TRAIN_LIMIT) @(posedge lclk);
      while (!(up_a && up_b) && cycle < 4 * TRAIN_LIMIT) @(posedge lclk);
      if (!(up_a && up_b) || aligns_b < 2) begin
        errors++;
        $display("ERROR bad SYNC without FEC: up %0b %0b after %0d trainings", up_a, up_b,
                 aligns_b);
      end
      check_maps("retraining");
    end else begin
      wait_trained("training");
    end
    if (init_cnt_a != first_inits || init_cnt_b != first_inits) begin
      errors++;
      $display("ERROR link init pulses %0d %0d after the first training", init_cnt_a, init_cnt_b);
    end
    traffic(3000);

    case (test_name)
      "retrain": begin
        pulse(retrain_a);
        wait_cycles(10);
        if (up_a) begin
          errors++;
          $display("ERROR link still up after RETRAIN");
        end
        wait_trained("retrain");
        if (init_cnt_a != 1 || init_cnt_b != 1) begin
          errors++;
          $display("ERROR retrain pulsed link init (%0d %0d)", init_cnt_a, init_cnt_b);
        end
        traffic(3000);
      end
      "reset": begin
        @(posedge lclk);
        rst_b_n = 1'b0;
        u_sb_ba.link_down(500);
        wait_cycles(10);
        rst_b_n = 1'b1;
        wait_cycles(1000);
        if (up_a) begin
          errors++;
          $display("ERROR die A still up after the partner's reset");
        end
        pulse(train_b);
        wait_trained("reset");
        if (init_cnt_a != 2 || init_cnt_b != 2) begin
          errors++;
          $display("ERROR link init pulses %0d %0d after the reset", init_cnt_a, init_cnt_b);
        end
        traffic(3000);
      end
      "standby": begin
        repeat (4) begin
          go_a = 1'b0;
          while (val_a) @(posedge lclk);
          wait_cycles(20);
          tx_on_a <= 1'b0;
          @(posedge lclk);
          clk_en_a <= 1'b0;
          wait_cycles($urandom_range(300, 50));
          clk_en_a <= 1'b1;
          tx_on_a  <= 1'b1;
          traffic(2000);
        end
      end
      // The lanes of A leave P0 as its transmitter stops, so die B sees
      // electrical idle and noise in place of the zero words
      "standby_eidle": begin
        repeat (4) begin
          go_a = 1'b0;
          while (val_a) @(posedge lclk);
          wait_cycles(20);
          tx_on_a <= 1'b0;
          lanes_off_ab <= 1'b1;
          @(posedge lclk);
          clk_en_a <= 1'b0;
          wait_cycles($urandom_range(300, 50));
          lanes_off_ab <= 1'b0;
          clk_en_a <= 1'b1;
          tx_on_a  <= 1'b1;
          traffic(2000);
        end
      end
      // A bit error on one lane in the first zero-word cycle of entries 1
      // and 3. With FEC on, data mode must end exactly as on a clean entry,
      // with FEC off one cycle later after one stray beat.
      "bad_zero": begin
        longint delta[4];
        strays_ok = 1'b1;
        for (int i = 0; i < 4; i++) begin
          longint last;
          longint start;
          go_a  = 1'b0;
          start = cycle;
          while ((val_a || exp_ab.size() != 0) && cycle - start < 1000) @(posedge lclk);
          wait_cycles(20);
          if (i % 2 == 1) u_inj_b.arm(i / 2, active_lane_b(), K_ZERO, 0, 1, u_inj_b.one_bit(1'b0));
          for (int l = 0; l < 16; l++) zero_first[l] = -1;
          zero_fall  = -1;
          zero_watch = 1'b1;
          tx_on_a <= 1'b0;
          @(posedge lclk);
          clk_en_a <= 1'b0;
          wait_cycles($urandom_range(300, 50));
          zero_watch = 1'b0;
          last = -1;
          for (int l = 0; l < exp_lanes_ab; l++) if (zero_first[l] > last) last = zero_first[l];
          delta[i] = zero_fall - last;
          $display("STANDBY entry %0d: data mode ends %0d cycles after the last lane's first zero word",
                   i, delta[i]);
          clk_en_a <= 1'b1;
          tx_on_a  <= 1'b1;
          traffic(2000);
        end
        if (delta[0] != delta[2] || delta[1] != delta[0] + (fec ? 0 : 1) ||
            delta[3] != delta[1]) begin
          errors++;
          $display("ERROR data mode ends %0d %0d %0d %0d cycles after the zero words", delta[0],
                   delta[1], delta[2], delta[3]);
        end
        if (strays_b != (fec ? 0 : 2)) begin
          errors++;
          $display("ERROR %0d stray beats at B, expected %0d", strays_b, fec ? 0 : 2);
        end
        check_fired("bad_zero", 0, 1);
        check_fired("bad_zero", 1, 1);
      end
      // A->B steps through the widths the way cd_rtx and cd_trn do it:
      // lanes woken first for a widening, idle beats, the receiver takes the
      // LM, the beat tag changes, and a narrowing drops lanes after the ACK
      "width": begin
        int widths[7] = '{1, 2, 0, 2, 1, 0, 1};
        int code = 0;
        foreach (widths[i]) begin
          go_a = 1'b0;
          while (val_a) @(posedge lclk);
          if (widths[i] < code) begin
            run_a <= 2'(widths[i]);
            wait_cycles(20);
          end
          wait_cycles(80);
          wlm_width_b <= 2'(widths[i]);
          pulse(wlm_b);
          wait_cycles(6);
          tag_a <= 2'(widths[i]);
          tag_force_a <= 1'b1;
          run_force_a <= 1'b1;
          wait_cycles(40);
          if (rxw_b != 2'(widths[i])) begin
            errors++;
            $display("ERROR die B receives at code %0d, expected %0d", rxw_b, widths[i]);
          end
          run_a <= 2'(widths[i]);
          code = widths[i];
          traffic(1500);
        end
      end
      // As in width, but at B one bit of the low byte of an idle word on
      // logical lane 0 is flipped after B has taken the new width. B must
      // take the phase from SYNC alone, so the flip leaves at most one stray
      // beat with that bit and no training. Normally the flip hits a type
      // byte of the old width before the switch SYNC. From x4 to x8, B takes
      // the LM only after the SYNC and the flip hits word 1 of a beat, which
      // a receiver hunting for a non-zero type byte would take for word 0.
      "width_flip": begin
        int widths[6] = '{1, 2, 1, 0, 2, 0};
        int code = 0;
        strays_ok = 1'b1;
        strays_single = 1'b1;
        link_watch = 1'b1;
        foreach (widths[i]) begin
          int lane;
          bit late;
          string note;
          logic [31:0] mask;
          go_a = 1'b0;
          while (val_a) @(posedge lclk);
          if (widths[i] < code) begin
            run_a <= 2'(widths[i]);
            wait_cycles(20);
          end
          wait_cycles(80);
          lane = int'(rxmap_b[4:0]);
          late = (code == 2 && widths[i] == 1);
          mask = 32'h1 << $urandom_range(7);

          // Width change in the usual order
          if (!late) begin
            wlm_width_b <= 2'(widths[i]);
            pulse(wlm_b);
            while (rxw_b != 2'(widths[i])) @(posedge lclk);
            wait_cycles(2);
            u_inj_b.arm_phase(i, lane, 1 << code, 0, $urandom_range(2), mask);
            while (u_inj_b.req_fired[i] == 0) @(posedge lclk);
            wait_cycles($urandom_range(8, 2));
          end
          tag_a <= 2'(widths[i]);
          tag_force_a <= 1'b1;
          run_force_a <= 1'b1;

          // LM taken after the switch SYNC
          if (late) begin
            wait_cycles(16);
            wlm_width_b <= 2'(widths[i]);
            pulse(wlm_b);
            while (rxw_b != 2'(widths[i])) @(posedge lclk);
            wait_cycles(2);
            u_inj_b.arm_phase(i, lane, 2, 1, $urandom_range(2), mask);
            while (u_inj_b.req_fired[i] == 0) @(posedge lclk);
          end
          wait_cycles(40);
          if (rxw_b != 2'(widths[i])) begin
            errors++;
            $display("ERROR die B receives at code %0d, expected %0d", rxw_b, widths[i]);
          end
          run_a <= 2'(widths[i]);
          note = late ? " (LM after SYNC)" : "";
          $display("x%0d to x%0d%s: flip of mask %08h on receive lane %0d at cycle %0d",
                   16 >> code, 16 >> widths[i], note, mask, lane, u_inj_b.req_cycle[i]);
          code = widths[i];
          traffic(1500);
        end
      end
      // A mapped lane of A dies in SLEEP (even seeds) or as die B starts
      // MARKER on the wake (odd seeds). The wake must repair it without a
      // link init.
      "sleep_dead": begin
        int lane;
        longint start;
        go_a = 1'b0;
        go_b = 1'b0;
        while (val_a || val_b) @(posedge lclk);
        wait_cycles(200);
        tx_on_a <= 1'b0;
        tx_on_b <= 1'b0;
        lanes_off_ab <= 1'b1;
        sleep <= 1'b1;
        @(posedge lclk);
        clk_en_a <= 1'b0;
        clk_en_b <= 1'b0;
        wait_cycles(500);
        if (lstate_a != 3'd5 || lstate_b != 3'd5) begin
          errors++;
          $display("ERROR link states %0d %0d in SLEEP", lstate_a, lstate_b);
        end

        lane = exp_map_ab[$urandom_range(15)];
        if (seed % 2 == 0) dead_ab = lane;
        clk_en_a <= 1'b1;
        clk_en_b <= 1'b1;
        tx_on_a <= 1'b1;
        tx_on_b <= 1'b1;
        lanes_off_ab <= 1'b0;
        sleep <= 1'b0;
        start = cycle;
        if (seed % 2 == 1) begin
          while (rxmode_b != 3'd3 && cycle - start < TRAIN_LIMIT) @(posedge lclk);
          dead_ab = lane;
        end
        if (seed % 2 == 0) $display("lane %0d of A dead in SLEEP", lane);
        else $display("lane %0d of A dead from MARKER on", lane);

        // The new map holds from the lane test of the retrain on
        while (mode_a != 3'd2 && cycle - start < TRAIN_LIMIT) @(posedge lclk);
        if (mode_a != 3'd2) begin
          errors++;
          $display("ERROR no lane test within %0d cycles of the wake", TRAIN_LIMIT);
        end
        drop_ab = dead_ab;
        plan_map(drop_ab, spare_a & spare_b, limit, exp_map_ab, exp_lanes_ab, exp_code_ab);
        wait_trained("wake");
        $display("wake: ACTIVE %0d cycles after SLEEP ended", cycle - start);
        if (init_cnt_a != 1 || init_cnt_b != 1) begin
          errors++;
          $display("ERROR wake pulsed link init (%0d %0d)", init_cnt_a, init_cnt_b);
        end
        traffic(3000);
      end
      default: ;
    endcase

    drain("end");
    $display("A->B %0d beats sent, %0d received, %0d idle; B->A %0d sent, %0d received, %0d idle",
             sent_ab, got_ab, idle_ab, sent_ba, got_ba, idle_ba);
    $display("lane monitor checks %0d %0d, errors %0d %0d", mon_checks_a, mon_checks_b,
             mon_errors_a, mon_errors_b);
    $display("deskew checks %0d %0d, errors %0d %0d", dsk_checks_a, dsk_checks_b, dsk_errors_a,
             dsk_errors_b);
    $display("ALIGN lock checks %0d %0d, errors %0d %0d; deskew restarts %0d %0d; trainings %0d %0d",
             lock_checks_a, lock_checks_b, lock_errors_a, lock_errors_b, restarts_a, restarts_b,
             aligns_a, aligns_b);
    for (int q = 0; q < 18; q++) begin
      if (lerr_cnt_a[q] != 0 || lerr_cnt_b[q] != 0) begin
        $display("receive lane %0d: lane errors A %0d B %0d", q, lerr_cnt_a[q], lerr_cnt_b[q]);
      end
    end
    if (fec_on_a != fec || fec_on_b != fec) begin
      errors++;
      $display("ERROR FEC mode %0b %0b, expected %0b", fec_on_a, fec_on_b, fec);
    end
    check_outcome();
    errors += mon_errors_a + mon_errors_b + dsk_errors_a + dsk_errors_b;
    errors += lock_errors_a + lock_errors_b;
    if (lock_checks_a < 18 - (dead_ba >= 0) || lock_checks_b < 18 - (dead_ab >= 0) - (broken >= 0)) begin
      errors++;
      $display("ERROR too few lanes locked");
    end
    if (got_ab < 300 || got_ba < 300 || mon_checks_a == 0 || mon_checks_b == 0 ||
        dsk_checks_a == 0 || dsk_checks_b == 0) begin
      errors++;
      $display("ERROR too little traffic checked");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG);
    $display("ERROR watchdog after %0d cycles", WATCHDOG);
    $display("TEST FAILED");
    $finish;
  end

endmodule
