// Unit testbench for cd_upk: random flits from a packer model, checked per class

module tb_cd_upk;

  typedef logic [127:0] slot_t;

  // Opcodes and header fields, typed in from the interface specification
  localparam int OP_AR = 1;
  localparam int OP_AW = 2;
  localparam int OP_WC = 3;
  localparam int OP_R = 4;
  localparam int OP_B = 5;
  localparam int OP_ST = 6;
  localparam int OP_RAW = 7;
  localparam int OP_LM = 8;
  localparam int CLS_RD = 0;
  localparam int CLS_WR = 1;
  localparam int CLS_RSP = 2;
  localparam int CLS_ST = 3;
  localparam int CLS_RAW = 4;
  localparam int CLASSES = 5;
  localparam int B_MAX = 64;
  localparam int WATCHDOG = 400000;

  // Credits the model grants above the rows freed, 168 of 192 rows in all
  int alloc[CLASSES] = '{4, 48, 48, 48, 20};

  // Expected message of one class, with its beat plan
  class upk_msg;
    int    cls;
    slot_t slots[$];
    int    beat_start[$];
    int    beat_cnt[$];

    // R and RAW headers leave beside their first data beat
    function void plan(int side, int data_beats);
      int pos;
      int n;
      if (cls != CLS_RSP && cls != CLS_RAW) begin
        beat_start.push_back(0);
        beat_cnt.push_back(1);
      end
      pos = 1;
      while (side > 0) begin
        n = (side > 4) ? 4 : side;
        beat_start.push_back(pos);
        beat_cnt.push_back(n);
        pos += n;
        side -= n;
      end
      for (int d = 0; d < data_beats; d++) begin
        beat_start.push_back(pos);
        beat_cnt.push_back(4);
        pos += 4;
      end
      if (pos != slots.size())
        $display("ERROR tb plan: %0d slots planned, %0d built", pos, slots.size());
    endfunction
  endclass

  // Clock and DUT signals
  logic         lclk = 1'b0;
  logic         lrst_n = 1'b0;
  logic         rtx_upk_valid = 1'b0;
  logic [511:0] rtx_upk_data = '0;
  logic [  1:0] rtx_upk_beat = '0;
  logic [  4:0] out_valid;
  logic [511:0] out_data             [CLASSES];
  logic [  2:0] out_cnt              [CLASSES];
  logic [127:0] rsp_hdr;
  logic [  4:0] out_first;
  logic [  4:0] out_last;
  logic [  4:0] out_ready = '0;
  logic         b_valid;
  logic [  7:0] b_id;
  logic [  1:0] b_resp;
  logic [  7:0] b_user;
  logic         b_ready = 1'b0;
  logic [  4:0] row_free;
  logic         lm_valid;
  logic [127:0] lm_data;
  logic [ 39:0] limit;
  logic         trn_link_init = 1'b0;
  logic         pwr_idle;
  logic [  4:0] rx_msg;
  logic         proto_err;
  logic         fatal_err;

  always #1 lclk = ~lclk;

  cd_upk dut (
      .lclk             (lclk),
      .lrst_n           (lrst_n),
      .rtx_upk_valid    (rtx_upk_valid),
      .rtx_upk_data     (rtx_upk_data),
      .rtx_upk_beat     (rtx_upk_beat),
      .upk_axm_rd_valid (out_valid[CLS_RD]),
      .upk_axm_rd_data  (out_data[CLS_RD]),
      .upk_axm_rd_cnt   (out_cnt[CLS_RD]),
      .upk_axm_rd_first (out_first[CLS_RD]),
      .upk_axm_rd_last  (out_last[CLS_RD]),
      .axm_upk_rd_ready (out_ready[CLS_RD]),
      .upk_axm_wr_valid (out_valid[CLS_WR]),
      .upk_axm_wr_data  (out_data[CLS_WR]),
      .upk_axm_wr_cnt   (out_cnt[CLS_WR]),
      .upk_axm_wr_first (out_first[CLS_WR]),
      .upk_axm_wr_last  (out_last[CLS_WR]),
      .axm_upk_wr_ready (out_ready[CLS_WR]),
      .upk_axs_rsp_valid(out_valid[CLS_RSP]),
      .upk_axs_rsp_data (out_data[CLS_RSP]),
      .upk_axs_rsp_cnt  (out_cnt[CLS_RSP]),
      .upk_axs_rsp_hdr  (rsp_hdr),
      .upk_axs_rsp_first(out_first[CLS_RSP]),
      .upk_axs_rsp_last (out_last[CLS_RSP]),
      .axs_upk_rsp_ready(out_ready[CLS_RSP]),
      .upk_stm_st_valid (out_valid[CLS_ST]),
      .upk_stm_st_data  (out_data[CLS_ST]),
      .upk_stm_st_cnt   (out_cnt[CLS_ST]),
      .upk_stm_st_first (out_first[CLS_ST]),
      .upk_stm_st_last  (out_last[CLS_ST]),
      .stm_upk_st_ready (out_ready[CLS_ST]),
      .upk_stm_raw_valid(out_valid[CLS_RAW]),
      .upk_stm_raw_data (out_data[CLS_RAW]),
      .upk_stm_raw_cnt  (out_cnt[CLS_RAW]),
      .upk_stm_raw_first(out_first[CLS_RAW]),
      .upk_stm_raw_last (out_last[CLS_RAW]),
      .stm_upk_raw_ready(out_ready[CLS_RAW]),
      .upk_axs_b_valid  (b_valid),
      .upk_axs_b_id     (b_id),
      .upk_axs_b_resp   (b_resp),
      .upk_axs_b_user   (b_user),
      .axs_upk_b_ready  (b_ready),
      .upk_crd_row_free (row_free),
      .upk_crd_lm_valid (lm_valid),
      .upk_crd_lm_data  (lm_data),
      .crd_upk_limit    (limit),
      .upk_trn_wlm_valid(),
      .upk_trn_wlm_width(),
      .upk_trn_wlm_epoch(),
      .trn_link_up      (1'b1),
      .trn_link_init    (trn_link_init),
      .trn_fec_on       (fec_on),
      .upk_pwr_idle     (pwr_idle),
      .upk_reg_rx_msg   (rx_msg),
      .upk_reg_proto_err(proto_err),
      .upk_trn_fatal_err(fatal_err)
  );

  // Model state
  upk_msg        exp_q             [CLASSES] [$];
  upk_msg        cur_msg           [CLASSES];
  int            cur_beat          [CLASSES];
  logic   [17:0] exp_b             [      $];
  logic   [39:0] exp_lm            [      $];
  int            slots_sent        [CLASSES];
  int            arrived           [CLASSES];
  int            freed             [CLASSES];
  int            delivered         [CLASSES];
  int            rx_count          [CLASSES];
  int            b_out;
  int            errors = 0;
  int            cycle = 0;
  int            proto_seen = 0;
  int            fatal_seen = 0;
  int            limit_force = 0;
  logic   [39:0] limit_forced;
  slot_t         pend              [      $];
  int            pend_cls;
  int            ready_pct         [CLASSES];
  int            b_ready_pct;
  bit            ready_hold = 1'b0;
  int            end_pct = 8;
  int            mix = 0;
  int            lrst_count = 0;
  int            init_count = 0;
  int            b_count = 0;
  int            lm_count = 0;
  bit            no_new = 1'b0;

  // FEC mode: the packer leaves slot 14 empty
  bit            fec_on = 1'b0;

  task automatic fail(string what);
    errors++;
    $display("ERROR %0d: %s", cycle, what);
  endtask

  // Credit limits from the rows freed so far
  always_comb begin
    for (int c = 0; c < CLASSES; c++) limit[8*c+:8] = 8'((freed[c] + alloc[c]) & 255);
    if (limit_force != 0) limit = limit_forced;
  end

  function automatic slot_t rnd_slot();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic int rnd_beats();
    case ($urandom % 4)
      0: return 16;
      1: return 1;
      default: return 1 + $urandom % 16;
    endcase
  endfunction

  // Message builders
  function automatic upk_msg build(int op);
    upk_msg m = new();
    slot_t  h = rnd_slot();
    int     side = 0;
    int     beats = 0;
    int     side_en = $urandom % 2;
    int     nseg;
    int     budget;
    int     segb;
    h[7:0] = 8'(op);
    case (op)
      OP_AR: m.cls = CLS_RD;
      OP_AW: begin
        m.cls = CLS_WR;
        beats = rnd_beats();
        h[104:101] = 4'(beats - 1);
        h[105] = 1'(side_en);
        side = side_en ? (beats + 1) / 2 : 0;
      end
      OP_WC: begin
        m.cls = CLS_WR;
        beats = rnd_beats();
        h[11:8] = 4'(beats - 1);
        h[12] = 1'(side_en);
        side = side_en ? (beats + 1) / 2 : 0;
      end
      OP_R: begin
        m.cls  = CLS_RSP;
        nseg   = 1 + $urandom % 4;
        budget = 16;
        h[9:8] = 2'(nseg - 1);
        for (int s = 0; s < nseg; s++) begin
          segb = 1 + $urandom % (budget - (nseg - 1 - s));
          if ($urandom % 2) segb = 1 + $urandom % 4;
          if (segb > budget - (nseg - 1 - s)) segb = budget - (nseg - 1 - s);
          h[10+24*s+18+:4] = 4'(segb - 1);
          budget -= segb;
          beats += segb;
        end
      end
      OP_ST: begin
        m.cls = CLS_ST;
        beats = rnd_beats();
        h[35:32] = 4'(beats - 1);
        h[36] = 1'(side_en);
        side = side_en ? (beats + 1) / 2 : 0;
      end
      default: begin
        m.cls = CLS_RAW;
        beats = 4;
      end
    endcase
    m.slots.push_back(h);
    for (int i = 0; i < side + 4 * beats; i++) m.slots.push_back(rnd_slot());
    m.plan(side, beats);
    return m;
  endfunction

  // Pick a message kind for the current mix
  function automatic int pick_op();
    int r = $urandom % 100;
    case (mix)
      1: return (r < 60) ? OP_AR : (r < 80) ? OP_B : OP_LM;
      2: return (r < 70) ? OP_ST : (r < 85) ? OP_RAW : OP_AR;
      default:
      return (r < 16) ? OP_AR : (r < 28) ? OP_AW : (r < 38) ? OP_WC : (r < 52) ? OP_R :
          (r < 64) ? OP_B : (r < 78) ? OP_ST : (r < 90) ? OP_RAW : OP_LM;
    endcase
  endfunction

  // Flit contents under construction
  slot_t flit    [16];
  int    flit_cls[16];
  int    flit_lm [16];

  // Start one message at slot i if credits allow; returns 0 to end the flit
  function automatic int start_msg();
    int     op = pick_op();
    upk_msg m;
    slot_t  h;
    int     n;
    if (no_new) return 0;
    if (op == OP_B) begin
      h = rnd_slot();
      h[7:0] = 8'(OP_B);
      n = 1 + $urandom % 4;
      h[9:8] = 2'(n - 1);
      if (b_out + n > B_MAX) return 0;
      for (int r = 0; r < n; r++) exp_b.push_back(h[10+20*r+:18]);
      b_out += n;
      pend.push_back(h);
      pend_cls = -1;
      return 1;
    end
    if (op == OP_LM) begin
      h = rnd_slot();
      h[7:0] = 8'(OP_LM);
      h[15:8] = ($urandom % 4 != 0) ? 8'd1 : 8'd2;
      pend.push_back(h);
      pend_cls = -2;
      return 1;
    end
    m = build(op);
    if (slots_sent[m.cls] + m.slots.size() > 4 * (freed[m.cls] + alloc[m.cls])) return 0;
    slots_sent[m.cls] += m.slots.size();
    exp_q[m.cls].push_back(m);
    foreach (m.slots[i]) pend.push_back(m.slots[i]);
    pend_cls = m.cls;
    return 1;
  endfunction

  // Fill a flit; returns the number of slots that carry something
  function automatic int build_flit();
    int used = 0;
    bit ended = 0;
    for (int i = 0; i < 16; i++) begin
      flit[i] = '0;
      flit_cls[i] = -1;
      flit_lm[i] = 0;
    end
    for (int i = 0; i < (fec_on ? 14 : 15) && !ended; i++) begin
      if (pend.size() == 0) begin
        if ((used > 0 && $urandom % 100 < end_pct) || !start_msg()) begin
          ended = 1;
        end
      end
      if (!ended) begin
        flit[i] = pend.pop_front();
        flit_cls[i] = (pend_cls >= 0) ? pend_cls : -1;
        flit_lm[i] = (pend_cls == -2 && flit[i][15:8] == 8'd1);
        used++;
      end
    end
    return used;
  endfunction

  // Idle cycles on the flit input
  task automatic idle(input int n);
    repeat (n) begin
      @(posedge lclk);
      rtx_upk_valid <= 1'b0;
    end
  endtask

  // Drive one flit, from this edge when now is set; a reset may cut it short
  task automatic send_flit(input int cut_beat, input bit now = 1'b0);
    logic [39:0] lm_sum;
    bit          lm_any;
    for (int b = 0; b < 4; b++) begin
      if (b == cut_beat) return;
      if (b != 0 || !now) @(posedge lclk);
      rtx_upk_valid <= 1'b1;
      rtx_upk_beat  <= 2'(b);
      for (int s = 0; s < 4; s++) rtx_upk_data[128*s+:128] <= flit[4*b+s];
      lm_sum = '0;
      lm_any = 0;
      for (int s = 0; s < 4; s++) begin
        if (flit_cls[4*b+s] >= 0) arrived[flit_cls[4*b+s]]++;
        if (flit_lm[4*b+s]) begin
          lm_any = 1;
          for (int c = 0; c < CLASSES; c++) lm_sum[8*c+:8] += flit[4*b+s][16+8*c+:8];
        end
      end
      if (lm_any) exp_lm.push_back(lm_sum);
    end
  endtask

  task automatic clear_model();
    for (int c = 0; c < CLASSES; c++) begin
      exp_q[c].delete();
      cur_msg[c]    = null;
      cur_beat[c]   = 0;
      slots_sent[c] = 0;
      arrived[c]    = 0;
      freed[c]      = 0;
    end
    exp_b.delete();
    exp_lm.delete();
    pend.delete();
    b_out = 0;
  endtask

  // Resets under traffic: the DUT is quiet while the model is cleared
  task automatic do_reset(input bit link_init);
    if (link_init) begin
      ready_hold = 1'b1;
      idle(2);
      trn_link_init <= 1'b1;
      init_count++;
      @(posedge lclk);
      trn_link_init <= 1'b0;
      @(posedge lclk);
      clear_model();
      ready_hold = 1'b0;
    end else begin
      lrst_n <= 1'b0;
      rtx_upk_valid <= 1'b0;
      lrst_count++;
      idle(1);
      clear_model();
      idle(1);
      lrst_n <= 1'b1;
    end
  endtask

  // Consumer readiness
  always @(posedge lclk) begin
    for (int c = 0; c < CLASSES; c++) begin
      out_ready[c] <= !ready_hold && ($urandom % 100 < ready_pct[c]);
    end
    b_ready <= !ready_hold && ($urandom % 100 < b_ready_pct);
  end

  // Delivery checks
  always @(posedge lclk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
    if (lrst_n) begin
      for (int c = 0; c < CLASSES; c++) begin
        if (out_valid[c] && out_ready[c]) check_beat(c);
        if (row_free[c]) begin
          freed[c]++;
          if (freed[c] > arrived[c] / 4)
            fail($sformatf("class %0d freed row %0d before its four slots arrived", c, freed[c]));
        end
        if (rx_msg[c]) rx_count[c]++;
      end
      if (b_valid && b_ready) begin
        if (exp_b.size() == 0) fail("B response with none expected");
        else begin
          if ({b_user, b_resp, b_id} != exp_b[0])
            fail($sformatf("B got %h expected %h", {b_user, b_resp, b_id}, exp_b[0]));
          void'(exp_b.pop_front());
          b_out--;
          b_count++;
        end
      end
      if (lm_valid) begin
        if (exp_lm.size() == 0) fail("credit LM with none expected");
        else begin
          if (lm_data[7:0] != 8'(OP_LM) || lm_data[15:8] != 8'd1 || lm_data[55:16] != exp_lm[0] ||
              lm_data[127:56] != '0)
            fail($sformatf("credit LM got %h expected sums %h", lm_data, exp_lm[0]));
          void'(exp_lm.pop_front());
          lm_count++;
        end
      end
      if (proto_err) proto_seen++;
      if (fatal_err) fatal_seen++;
    end
  end

  task automatic check_beat(int c);
    upk_msg m;
    int     k;
    int     start;
    int     cnt;
    if (cur_msg[c] == null) begin
      if (exp_q[c].size() == 0) begin
        fail($sformatf("class %0d beat with no message expected", c));
        return;
      end
      cur_msg[c]  = exp_q[c].pop_front();
      cur_beat[c] = 0;
    end
    m     = cur_msg[c];
    k     = cur_beat[c];
    start = m.beat_start[k];
    cnt   = m.beat_cnt[k];
    if (out_cnt[c] != 3'(cnt))
      fail($sformatf("class %0d beat %0d cnt %0d expected %0d", c, k, out_cnt[c], cnt));
    if (out_first[c] != (k == 0)) fail($sformatf("class %0d beat %0d first flag wrong", c, k));
    if (c == CLS_RSP && k == 0 && rsp_hdr != m.slots[0])
      fail($sformatf("R header got %h expected %h", rsp_hdr, m.slots[0]));
    if (out_last[c] != (k == m.beat_cnt.size() - 1))
      fail($sformatf("class %0d beat %0d last flag wrong", c, k));
    for (int s = 0; s < 4; s++) begin
      if (s < cnt && out_data[c][128*s+:128] != m.slots[start+s])
        fail($sformatf(
             "class %0d beat %0d slot %0d got %h expected %h",
             c,
             k,
             s,
             out_data[c][128*s+:128],
             m.slots[start+s]
             ));
      if (s >= cnt && out_data[c][128*s+:128] != '0)
        fail($sformatf("class %0d beat %0d unused slot %0d not zero", c, k, s));
    end
    if (k == m.beat_cnt.size() - 1) begin
      cur_msg[c] = null;
      delivered[c]++;
    end else begin
      cur_beat[c] = k + 1;
    end
  endtask

  function automatic int model_empty();
    for (int c = 0; c < CLASSES; c++) if (exp_q[c].size() != 0 || cur_msg[c] != null) return 0;
    return (exp_b.size() == 0 && exp_lm.size() == 0);
  endfunction

  task automatic set_ready(int pct, int bpct);
    for (int c = 0; c < CLASSES; c++) ready_pct[c] = pct;
    b_ready_pct = bpct;
  endtask

  // Wait until everything sent has been delivered, then check row frees
  task automatic drain(string what);
    int t = 0;
    set_ready(100, 100);

    // Finish a message that continues into the next flit
    no_new = 1'b1;
    while (pend.size() != 0) begin
      void'(build_flit());
      send_flit(-1);
    end
    no_new = 1'b0;
    while ((!model_empty() || !pwr_idle) && t < 5000) begin
      idle(1);
      t++;
    end
    idle(4);
    if (!model_empty()) fail($sformatf("%s: messages left undelivered", what));
    if (!pwr_idle) fail($sformatf("%s: upk_pwr_idle low after drain", what));
    for (int c = 0; c < CLASSES; c++) begin
      if (freed[c] != arrived[c] / 4)
        fail(
            $sformatf(
            "%s: class %0d freed %0d rows, %0d full rows arrived", what, c, freed[c], arrived[c] / 4
            ));
    end
  endtask

  // Random traffic with resets
  task automatic random_phase(int flits, int resets);
    int cut;
    bit link_init;
    int next_reset = (resets > 0) ? 1 + $urandom % flits : -1;
    for (int n = 0; n < flits; n++) begin
      if (n % 64 == 0) begin
        set_ready($urandom % 3 == 0 ? 100 : 20 + $urandom % 80, 30 + $urandom % 70);
        for (int c = 0; c < CLASSES; c++) if ($urandom % 6 == 0) ready_pct[c] = 0;
        mix = $urandom % 3;
        end_pct = ($urandom % 2) ? 3 : 25;
      end
      if ($urandom % 4 == 0) idle($urandom % 6);
      if (build_flit() == 0) begin
        idle(1);
        continue;
      end
      if (n == next_reset) begin
        // Only a link-domain reset can cut a flit; a link init falls between flits
        link_init = $urandom % 2;
        cut = link_init ? -1 : $urandom % 4;
        send_flit(cut, 1'b0);
        do_reset(link_init);
        resets--;
        next_reset = (resets > 0) ? n + 1 + $urandom % (flits - n) : -1;
        // Access in the first cycle after the reset
        if (build_flit() != 0) send_flit(-1, 1'b1);
        continue;
      end
      send_flit(-1);
    end
  endtask

  // One AR on an idle link
  task automatic ar_latency();
    upk_msg m;
    int t = 0;
    set_ready(100, 100);
    mix = 1;
    pend.delete();
    for (int i = 0; i < 16; i++) begin
      flit[i] = '0;
      flit_cls[i] = -1;
      flit_lm[i] = 0;
    end
    m = build(OP_AR);
    flit[0] = m.slots[0];
    exp_q[CLS_RD].push_back(m);
    slots_sent[CLS_RD]++;
    flit_cls[0] = CLS_RD;
    fork
      send_flit(-1);
      begin
        @(posedge lclk);
        while (!out_valid[CLS_RD] && t < 20) begin
          @(posedge lclk);
          t++;
        end
        // The beat is sampled at the second edge and valid at edge t + 1
        $display("AR latency: upk_axm_rd_valid %0d cycles after the flit beat", t - 1);
        if (t - 1 > 3) fail($sformatf("AR latency %0d cycles, expected at most 3", t - 1));
      end
    join
  endtask

  // A 65-slot ST message read out at one beat a cycle after its header
  task automatic st_burst();
    upk_msg m;
    int     beats_seen = 0;
    int     gaps = 0;
    int     t = 0;
    set_ready(100, 100);
    mix = 1;
    ready_pct[CLS_ST] = 0;
    m = build(OP_ST);
    while (m.slots.size() != 65) m = build(OP_ST);
    exp_q[CLS_ST].push_back(m);
    slots_sent[CLS_ST] += 65;
    foreach (m.slots[i]) pend.push_back(m.slots[i]);
    pend_cls = CLS_ST;
    while (pend.size() != 0) begin
      void'(build_flit());
      send_flit(-1);
    end
    idle(20);
    ready_pct[CLS_ST] = 100;
    while (beats_seen < 17 && t < 100) begin
      idle(1);
      t++;
      if (out_valid[CLS_ST] && out_ready[CLS_ST]) beats_seen++;
      else if (beats_seen > 0) gaps++;
    end
    $display("ST 65-slot message: 17 beats in %0d cycles after the first, %0d idle cycles", t,
             gaps);
    if (gaps != 0) fail("ST message not delivered at one beat per cycle");
  endtask

  // A fatal error is logged once and asks for the link to go down once, however
  // many beats follow it
  task automatic check_fatal_once(string what, int proto_before, int fatal_before);
    if (proto_seen - proto_before != 1 || fatal_seen - fatal_before != 1)
      fail($sformatf("%s: %0d protocol errors and %0d take-down requests, expected one each",
                     what, proto_seen - proto_before, fatal_seen - fatal_before));
    else $display("%s raised upk_reg_proto_err and upk_trn_fatal_err once", what);
  endtask

  // Arrivals beyond the grant and B beyond the queue
  task automatic error_cases();
    upk_msg m;
    int     proto_before;
    int     fatal_before;
    slot_t  h;
    drain("before error cases");

    // RAW message with no rows granted
    for (int c = 0; c < CLASSES; c++) limit_forced[8*c+:8] = 8'((freed[c] + alloc[c]) & 255);
    limit_forced[8*CLS_RAW+:8] = 8'(((slots_sent[CLS_RAW] + 3) / 4) & 255);
    limit_force = 1;
    ready_pct[CLS_RAW] = 0;
    proto_before = proto_seen;
    fatal_before = fatal_seen;
    repeat (3) begin
      m = build(OP_RAW);
      foreach (m.slots[i]) pend.push_back(m.slots[i]);
    end
    pend_cls = -1;
    while (pend.size() != 0) begin
      void'(build_flit());
      send_flit(-1);
    end
    idle(5);
    check_fatal_once("an arrival beyond the grant", proto_before, fatal_before);
    if (out_valid[CLS_RAW] && out_last[CLS_RAW]) fail("dropped RAW message was delivered whole");
    limit_force = 0;
    do_reset(1);

    // 65 B responses with BREADY low
    b_ready_pct  = 0;
    proto_before = proto_seen;
    fatal_before = fatal_seen;
    for (int r = 0; r < 17; r++) begin
      h = rnd_slot();
      h[7:0] = 8'(OP_B);
      h[9:8] = 2'd3;
      pend.push_back(h);
    end
    pend_cls = -1;
    while (pend.size() != 0) begin
      void'(build_flit());
      send_flit(-1);
    end
    idle(5);
    check_fatal_once("a B beyond the queue", proto_before, fatal_before);
    do_reset(1);
  endtask

  int seed = 1;
  int flits = 3000;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("FLITS=%d", flits)) flits = 3000;
    fec_on = $test$plusargs("FEC");
    void'($urandom(seed));
    $display("tb_cd_upk: seed %0d, %0d flits%s", seed, flits, fec_on ? ", FEC on" : "");
    clear_model();
    for (int c = 0; c < CLASSES; c++) begin
      delivered[c] = 0;
      rx_count[c]  = 0;
    end
    set_ready(100, 100);
    repeat (3) @(posedge lclk);
    lrst_n <= 1'b1;

    // Access in the first cycle after reset
    mix = 0;
    void'(build_flit());
    send_flit(-1, 1'b1);

    random_phase(flits, 4);
    drain("random traffic");
    // Four ARs so that one of them completes the RD staging row
    repeat (4) begin
      ar_latency();
      drain("AR latency");
    end
    st_burst();
    drain("ST burst");
    error_cases();

    $display("%0d B responses, %0d credit LMs, %0d link-domain resets, %0d link inits", b_count,
             lm_count, lrst_count, init_count);
    for (int c = 0; c < CLASSES; c++)
    $display(
        "class %0d: %0d messages delivered, %0d counted by upk_reg_rx_msg",
        c,
        delivered[c],
        rx_count[c]
    );
    for (int c = 0; c < CLASSES; c++) begin
      if (delivered[c] == 0) fail($sformatf("class %0d delivered nothing", c));
      // A link-domain reset can clear a pulse for a message handed over at that edge
      if (rx_count[c] > delivered[c] || rx_count[c] < delivered[c] - lrst_count)
        fail($sformatf(
             "class %0d upk_reg_rx_msg counted %0d of %0d messages", c, rx_count[c], delivered[c]));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
