// cd_stm looped back to itself: stream and raw flit sources, sinks and checks

module tb_stream (
    input  logic clk,
    input  logic rst_n,
    input  logic link_up,
    input  int   loss_epoch,
    input  logic port_block,
    output int   errors
);


  // Unit nets
  logic [511:0] s_tdata;
  logic [63:0] s_tkeep;
  logic s_tlast;
  logic [7:0] s_tid;
  logic [7:0] s_tdest;
  logic [7:0] s_tuser;
  logic s_tvalid;
  logic s_tready;
  logic [511:0] m_tdata;
  logic [63:0] m_tkeep;
  logic m_tlast;
  logic [7:0] m_tid;
  logic [7:0] m_tdest;
  logic [7:0] m_tuser;
  logic m_tvalid;
  logic m_tready;
  logic [511:0] s_fdata;
  logic s_fvalid;
  logic s_fready;
  logic [511:0] m_fdata;
  logic m_flast;
  logic m_fvalid;
  logic m_fready;
  logic st_valid, st_last, st_ready, raw_valid, raw_last, raw_ready;
  logic [511:0] st_data, raw_data;
  logic [2:0] st_cnt, raw_cnt;
  logic [6:0] st_len, raw_len;
  logic ust_valid, ust_first, ust_last, ust_ready, uraw_valid, uraw_first, uraw_last, uraw_ready;
  logic [511:0] ust_data, uraw_data;
  logic [2:0] ust_cnt, uraw_cnt;
  logic raw_next_valid, raw_next_last, raw_next_ready, raw_busy;
  logic [511:0] raw_next_data;
  logic [2:0] raw_next_cnt;
  logic [6:0] raw_next_len;
  logic lraw_valid, lraw_last, lraw_ready;
  logic [511:0] lraw_data;
  logic [2:0] lraw_cnt;
  logic [6:0] lraw_len;
  logic stm_idle, stm_cut;
  logic [7:0] st_flush = 8'd12;
  int stall_pct = 25;
  int gap_pct = 20;
  int ln_errors[2];
  int ln_msgs[2];
  int sink_ready_pct = 80;
  int max_active = 4;
  int valid_pct = 85;
  int start_pct = 30;
  int user_step = 7;

  cd_stm u_stm (
      .lclk             (clk),
      .lrst_n           (rst_n),
      .s_axis_tdata     (s_tdata),
      .s_axis_tkeep     (s_tkeep),
      .s_axis_tlast     (s_tlast),
      .s_axis_tid       (s_tid),
      .s_axis_tdest     (s_tdest),
      .s_axis_tuser     (s_tuser),
      .s_axis_tvalid    (s_tvalid),
      .s_axis_tready    (s_tready),
      .m_axis_tdata     (m_tdata),
      .m_axis_tkeep     (m_tkeep),
      .m_axis_tlast     (m_tlast),
      .m_axis_tid       (m_tid),
      .m_axis_tdest     (m_tdest),
      .m_axis_tuser     (m_tuser),
      .m_axis_tvalid    (m_tvalid),
      .m_axis_tready    (m_tready),
      .s_flit_data      (s_fdata),
      .s_flit_valid     (s_fvalid),
      .s_flit_ready     (s_fready),
      .m_flit_data      (m_fdata),
      .m_flit_last      (m_flast),
      .m_flit_valid     (m_fvalid),
      .m_flit_ready     (m_fready),
      .stm_pck_st_valid (st_valid),
      .stm_pck_st_data  (st_data),
      .stm_pck_st_cnt   (st_cnt),
      .stm_pck_st_last  (st_last),
      .stm_pck_st_len   (st_len),
      .pck_stm_st_ready (st_ready),
      .stm_pck_st_next_valid(),
      .stm_pck_st_next_data(),
      .stm_pck_st_next_cnt(),
      .stm_pck_st_next_last(),
      .stm_pck_st_next_len(),
      .pck_stm_st_next_ready(1'b0),
      .stm_pck_raw_valid(raw_valid),
      .stm_pck_raw_data (raw_data),
      .stm_pck_raw_cnt  (raw_cnt),
      .stm_pck_raw_last (raw_last),
      .stm_pck_raw_len  (raw_len),
      .pck_stm_raw_ready(raw_ready),
      .stm_pck_raw_next_valid(raw_next_valid),
      .stm_pck_raw_next_data(raw_next_data),
      .stm_pck_raw_next_cnt(raw_next_cnt),
      .stm_pck_raw_next_last(raw_next_last),
      .stm_pck_raw_next_len(raw_next_len),
      .pck_stm_raw_next_ready(raw_next_ready),
      .stm_pck_st_busy(),
      .stm_pck_raw_busy(raw_busy),
      .upk_stm_st_valid (ust_valid),
      .upk_stm_st_data  (ust_data),
      .upk_stm_st_cnt   (ust_cnt),
      .upk_stm_st_first (ust_first),
      .upk_stm_st_last  (ust_last),
      .stm_upk_st_ready (ust_ready),
      .upk_stm_raw_valid(uraw_valid),
      .upk_stm_raw_data (uraw_data),
      .upk_stm_raw_cnt  (uraw_cnt),
      .upk_stm_raw_first(uraw_first),
      .upk_stm_raw_last (uraw_last),
      .stm_upk_raw_ready(uraw_ready),
      .trn_link_lost    (!link_up),
      .pwr_port_block   (port_block),
      .cfg_st_flush     (st_flush),
      .stm_pwr_idle     (stm_idle),
      .stm_reg_cut      (stm_cut)
  );

  tb_link_chan #(
      .NAME("ST"),
      .MAX_DELAY(30)
  ) u_ln_st (
      .stall_pct(stall_pct),
      .gap_pct(gap_pct),
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up),
      .src_valid(st_valid),
      .src_data(st_data),
      .src_cnt(st_cnt),
      .src_last(st_last),
      .src_len(st_len),
      .src_ready(st_ready),
      .dst_valid(ust_valid),
      .dst_data(ust_data),
      .dst_cnt(ust_cnt),
      .dst_first(ust_first),
      .dst_hdr(),
      .dst_last(ust_last),
      .dst_ready(ust_ready),
      .errors(ln_errors[0]),
      .messages(ln_msgs[0])
  );

  tb_link_chan #(
      .NAME("RAW"),
      .MAX_DELAY(30),
      .HDR_BESIDE(1'b1)
  ) u_ln_raw (
      .stall_pct(stall_pct),
      .gap_pct(gap_pct),
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up),
      .src_valid(lraw_valid),
      .src_data(lraw_data),
      .src_cnt(lraw_cnt),
      .src_last(lraw_last),
      .src_len(lraw_len),
      .src_ready(lraw_ready),
      .dst_valid(uraw_valid),
      .dst_data(uraw_data),
      .dst_cnt(uraw_cnt),
      .dst_first(uraw_first),
      .dst_hdr(),
      .dst_last(uraw_last),
      .dst_ready(uraw_ready),
      .errors(ln_errors[1]),
      .messages(ln_msgs[1])
  );

  // ------------------------------------------------------------------
  // Raw packer port. Beats taken from cd_stm, with the next first beat beside
  // a last beat when offered, wait here until their message is whole and then
  // go to the link model one a cycle. Ready follows valid as in cd_pck.
  typedef struct {
    logic [511:0] data;
    logic [2:0]   cnt;
    logic         last;
    logic [6:0]   len;
  } rbeat_t;

  rbeat_t raw_buf           [$];
  int     raw_buf_msgs = 0;
  int     raw_buf_limit = 12;
  int     raw_stall_pct = 25;
  int     raw_next_pct = 50;
  logic   raw_roll;
  logic   raw_next_roll;
  longint raw_cycle = 0;
  longint raw_slots_in = 0;
  longint raw_first_cycle = -1;
  longint raw_last_cycle = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_roll      <= 1'b0;
      raw_next_roll <= 1'b0;
    end else begin
      raw_roll      <= ($urandom_range(99) >= raw_stall_pct);
      raw_next_roll <= ($urandom_range(99) < raw_next_pct);
    end
  end

  // Beat taken at the packer port
  task automatic raw_take(logic [511:0] data, logic [2:0] cnt, logic last, logic [6:0] len);
    rbeat_t b;
    b.data = data;
    b.cnt  = cnt;
    b.last = last;
    b.len  = len;
    raw_buf.push_back(b);
    if (last) raw_buf_msgs++;
    raw_slots_in += cnt;
    if (raw_first_cycle < 0) raw_first_cycle = raw_cycle;
    raw_last_cycle = raw_cycle;
  endtask

  // The link model and cd_stm sample these at the same edge, so everything
  // they see is registered
  logic raw_room;

  assign raw_ready = raw_valid & raw_roll & raw_room & link_up;
  assign raw_next_ready = raw_ready & raw_next_valid & raw_next_roll;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_buf.delete();
      raw_buf_msgs = 0;
      raw_room   <= 1'b0;
      lraw_valid <= 1'b0;
      lraw_data  <= '0;
      lraw_cnt   <= '0;
      lraw_last  <= 1'b0;
      lraw_len   <= '0;
    end else begin
      raw_cycle++;
      if (!link_up) begin
        raw_buf.delete();
        raw_buf_msgs = 0;
      end else begin
        if (lraw_valid && lraw_ready) begin
          if (raw_buf[0].last) raw_buf_msgs--;
          void'(raw_buf.pop_front());
        end
        if (raw_next_valid && !(raw_valid && raw_last)) begin
          $display("ERROR raw next beat offered without a last beat");
          errors++;
        end
        if (raw_valid && !raw_busy) begin
          $display("ERROR raw message offered with busy low");
          errors++;
        end
        if (raw_valid && raw_ready) begin
          raw_take(raw_data, raw_cnt, raw_last, raw_len);
        end
        if (raw_next_valid && raw_next_ready) begin
          raw_take(raw_next_data, raw_next_cnt, raw_next_last, raw_next_len);
        end
      end
      raw_room   <= (raw_buf.size() + 2 <= raw_buf_limit);
      lraw_valid <= link_up && (raw_buf_msgs > 0);
      if (raw_buf.size() > 0) begin
        lraw_data <= raw_buf[0].data;
        lraw_cnt  <= raw_buf[0].cnt;
        lraw_last <= raw_buf[0].last;
        lraw_len  <= raw_buf[0].len;
      end
    end
  end

  // ------------------------------------------------------------------
  // Stream source: several packets open at once, beats interleaved across TIDs
  typedef struct {
    logic [511:0] data;
    logic [63:0]  keep;
    logic         last;
    logic [7:0]   tdest;
    logic [7:0]   tuser;
    int           epoch;
    int           first;
  } sbeat_t;

  typedef struct {
    logic [7:0] tid;
    logic [7:0] tdest;
    int         seq;
    int         beats;
    int         sent;
    logic       sparse;
    int         epoch;
  } spkt_t;

  spkt_t  active             [  $];
  sbeat_t expect_q           [256] [$];
  int     pos                [256];
  logic   tid_busy           [256];
  int     pkt_seq = 0;
  int     pkts_todo = 0;
  int     pkt_max_beats = 40;
  int     sparse_pct = 30;
  int     cur = -1;
  int     beats_in = 0;
  int     beats_out = 0;
  int     pkts_out = 0;
  int     cuts_seen = 0;
  int     cut_pulses = 0;
  int     skipped = 0;

  function automatic logic [511:0] s_data(int seq, int beat, logic [7:0] tid);
    logic [511:0] v;
    for (int w = 0; w < 16; w++) v[32*w+:32] = 32'(seq * 32'h2C1B_3C6D + beat * 32'h297A_2D39 + w);
    v[31:0]  = 32'(seq);
    v[47:32] = 16'(beat);
    v[55:48] = tid;
    return v;
  endfunction

  function automatic logic [63:0] s_keep(int seq, int beat, logic sparse);
    logic [63:0] k;
    if (!sparse) return '1;
    k = {32'(seq * 32'h9E37_79B9 ^ beat), 32'(beat * 32'h85EB_CA6B + seq)};
    if (beat % 4 == 1) k = '0;
    return k;
  endfunction

  // TUSER changes every user_step beats, which also cuts segments
  function automatic logic [7:0] s_user(int seq, int beat);
    return 8'(seq) ^ 8'(beat / user_step);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_tvalid <= 1'b0;
      cur = -1;
    end else begin
      if (s_tvalid && s_tready) begin
        spkt_t  p;
        sbeat_t b;
        p = active[cur];
        b.data = s_tdata;
        b.keep = s_tkeep;
        b.last = s_tlast;
        b.tdest = s_tdest;
        b.tuser = s_tuser;
        if (p.sent == 0) active[cur].epoch = link_up ? loss_epoch : loss_epoch - 1;
        b.epoch = active[cur].epoch;
        b.first = (p.sent == 0);
        expect_q[p.tid].push_back(b);
        beats_in++;
        active[cur].sent = p.sent + 1;
        if (s_tlast) begin
          tid_busy[p.tid] = 1'b0;
          active.delete(cur);
        end
        s_tvalid <= 1'b0;
        cur = -1;
      end
      // New packets
      if (pkts_todo > 0 && active.size() < max_active && $urandom_range(99) < start_pct) begin
        spkt_t p;
        p.tid = ($urandom_range(3) == 0) ? 8'($urandom) : 8'($urandom_range(5));
        if (!tid_busy[p.tid]) begin
          p.tdest  = 8'($urandom);
          p.seq    = pkt_seq++;
          p.beats  = (pkt_max_beats == 64) ? 64 : $urandom_range(pkt_max_beats, 1);
          p.sent   = 0;
          p.sparse = ($urandom_range(99) < sparse_pct);
          p.epoch  = loss_epoch;
          tid_busy[p.tid] = 1'b1;
          active.push_back(p);
          pkts_todo--;
        end
      end
      // Next beat, from a random open packet
      if ((!s_tvalid || s_tready) && active.size() > 0 && $urandom_range(99) < valid_pct) begin
        spkt_t p;
        cur = $urandom_range(active.size() - 1);
        p   = active[cur];
        s_tvalid <= 1'b1;
        s_tdata  <= s_data(p.seq, p.sent, p.tid);
        s_tkeep  <= s_keep(p.seq, p.sent, p.sparse);
        s_tlast  <= (p.sent == p.beats - 1);
        s_tid    <= p.tid;
        s_tdest  <= p.tdest;
        s_tuser  <= s_user(p.seq, p.sent);
      end
    end
  end

  // Stream sink and check, per TID in order
  always @(posedge clk) m_tready <= ($urandom_range(99) < sink_ready_pct);

  always @(posedge clk) begin
    if (rst_n && stm_cut) cut_pulses++;
    if (rst_n && m_tvalid && m_tready) begin
      int   t;
      logic done;
      t = m_tid;
      beats_out++;
      if (m_tkeep == '0 && m_tlast && m_tdata == '0) begin
        // A closing beat must end a packet cut by link loss
        cuts_seen++;
        if (pos[t] == 0 || expect_q[t].size() == 0 || expect_q[t][0].epoch == loss_epoch) begin
          $display("ERROR stream tid %0h: closing beat with no cut packet open", t);
          errors++;
        end else begin
          if (m_tdest !== expect_q[t][0].tdest) begin
            $display("ERROR stream tid %0h: closing beat TDEST %0h", t, m_tdest);
            errors++;
          end
          done = 1'b0;
          while (!done && expect_q[t].size() > 0) begin
            done = expect_q[t][0].last;
            void'(expect_q[t].pop_front());
          end
          pos[t] = 0;
        end
      end else begin
        // Packets lost whole around a link loss are skipped
        while (pos[t] == 0 && expect_q[t].size() > 0 && expect_q[t][0].epoch != loss_epoch &&
               expect_q[t][0].data !== m_tdata) begin
          done = 1'b0;
          while (!done && expect_q[t].size() > 0) begin
            done = expect_q[t][0].last;
            void'(expect_q[t].pop_front());
          end
          skipped++;
        end
        if (expect_q[t].size() == 0) begin
          $display("ERROR stream tid %0h: unexpected beat", t);
          errors++;
        end else begin
          sbeat_t e;
          e = expect_q[t][0];
          if (m_tdata !== e.data || m_tkeep !== e.keep || m_tlast !== e.last ||
              m_tdest !== e.tdest || m_tuser !== e.tuser) begin
            $display(
                "ERROR stream tid %0h beat %0d: data %0b keep %0b last %0b/%0b dest %0b user %0b",
                t, pos[t], m_tdata === e.data, m_tkeep === e.keep, m_tlast, e.last,
                m_tdest === e.tdest, m_tuser === e.tuser);
            errors++;
          end
          void'(expect_q[t].pop_front());
          pos[t] = e.last ? 0 : pos[t] + 1;
          if (e.last) pkts_out++;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Raw flit source and sink
  typedef struct {
    int seq;
    int epoch;
  } rflit_t;

  rflit_t flit_q            [$];
  int     flits_todo = 0;
  int     flit_seq = 0;
  int     flit_beat = 0;
  int     flit_epoch = 0;
  int     flits_out = 0;
  int     out_beat = 0;
  int     flits_skipped = 0;
  int     flit_valid_pct = 80;
  int     flit_ready_pct = 80;

  function automatic logic [511:0] f_data(int seq, int beat);
    logic [511:0] v;
    for (int w = 0; w < 16; w++) v[32*w+:32] = 32'(seq * 32'h0019_660D + beat * 32'h3C6E_F35F + w);
    v[31:0]  = 32'(seq);
    v[39:32] = 8'(beat);
    return v;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_fvalid <= 1'b0;
    end else begin
      if (s_fvalid && s_fready) begin
        // A beat taken while the link is down is already at risk
        if (flit_beat == 0) flit_epoch = link_up ? loss_epoch : loss_epoch - 1;
        if (flit_beat == 3) begin
          rflit_t f;
          f.seq   = flit_seq;
          f.epoch = flit_epoch;
          flit_q.push_back(f);
          flit_seq++;
          flits_todo--;
          flit_beat = 0;
        end else begin
          flit_beat++;
        end
        s_fvalid <= 1'b0;
      end
      if ((!s_fvalid || s_fready) && flits_todo > 0 && $urandom_range(99) < flit_valid_pct) begin
        s_fvalid <= 1'b1;
        s_fdata  <= f_data(flit_seq, flit_beat);
      end
    end
  end

  always @(posedge clk) m_fready <= ($urandom_range(99) < flit_ready_pct);

  always @(posedge clk) begin
    if (rst_n && m_fvalid && m_fready) begin
      while (out_beat == 0 && flit_q.size() > 0 && flit_q[0].epoch != loss_epoch &&
             m_fdata !== f_data(
          flit_q[0].seq, 0
      )) begin
        void'(flit_q.pop_front());
        flits_skipped++;
      end
      if (flit_q.size() == 0) begin
        $display("ERROR raw flit beat with none expected");
        errors++;
      end else begin
        if (m_fdata !== f_data(flit_q[0].seq, out_beat) || m_flast !== (out_beat == 3)) begin
          $display("ERROR raw flit %0d beat %0d: data %0b last %0b", flit_q[0].seq, out_beat,
                   m_fdata === f_data(flit_q[0].seq, out_beat), m_flast);
          errors++;
        end
        if (out_beat == 3) begin
          void'(flit_q.pop_front());
          flits_out++;
          out_beat = 0;
        end else begin
          out_beat++;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Tasks for the test sequence
  task automatic run(int packets, int max_beats, int sparse, int flits);
    pkts_todo     = packets;
    pkt_max_beats = max_beats;
    sparse_pct    = sparse;
    flits_todo    = flits;
  endtask

  // Raw flits back to back with no stalls: slots taken at the packer port per
  // cycle, from the first beat taken to the last
  task automatic raw_rate(int flits, output real rate);
    int keep_valid, keep_ready, keep_stall, keep_next, keep_limit;
    keep_valid = flit_valid_pct;
    keep_ready = flit_ready_pct;
    keep_stall = raw_stall_pct;
    keep_next = raw_next_pct;
    keep_limit = raw_buf_limit;
    flit_valid_pct = 100;
    flit_ready_pct = 100;
    raw_stall_pct = 0;
    raw_next_pct = 100;
    raw_buf_limit = 4 * 5 * flits + 2;
    raw_slots_in = 0;
    raw_first_cycle = -1;
    raw_last_cycle = -1;
    flits_todo = flits;
    while (flits_todo > 0 || flit_beat != 0 || raw_busy) @(posedge clk);
    rate = real'(raw_slots_in) / real'(raw_last_cycle - raw_first_cycle + 1);
    flit_valid_pct = keep_valid;
    flit_ready_pct = keep_ready;
    raw_stall_pct = keep_stall;
    raw_next_pct = keep_next;
    raw_buf_limit = keep_limit;
  endtask

  // A reset of the unit loses everything in flight
  task automatic reset_flush();
    active.delete();
    for (int t = 0; t < 256; t++) begin
      skipped += expect_q[t].size();
      expect_q[t].delete();
      pos[t] = 0;
      tid_busy[t] = 1'b0;
    end
    flits_skipped += flit_q.size();
    flit_q.delete();
    flit_beat = 0;
    out_beat = 0;
    cur = -1;
  endtask

  function automatic int pending();
    int n;
    n = flit_q.size();
    for (int t = 0; t < 256; t++) n += expect_q[t].size();
    return n;
  endfunction

  // Everything left over must have been put at risk by a link loss
  task automatic drain(int limit);
    int n;
    n = 0;
    while ((pkts_todo > 0 || active.size() > 0 || flits_todo > 0 || flit_beat != 0 ||
            !stm_idle || pending() != 0) && n < limit) begin
      @(posedge clk);
      n++;
      if (pkts_todo == 0 && active.size() == 0 && flits_todo == 0 && stm_idle) begin
        logic stale;
        stale = 1'b1;
        for (int t = 0; t < 256; t++) begin
          foreach (expect_q[t][i]) if (expect_q[t][i].epoch == loss_epoch) stale = 1'b0;
        end
        foreach (flit_q[i]) if (flit_q[i].epoch == loss_epoch) stale = 1'b0;
        if (stale && n > 2000) begin
          for (int t = 0; t < 256; t++) begin
            if (pos[t] != 0) begin
              $display("ERROR stream tid %0h: packet left open at the output", t);
              errors++;
            end
            skipped += expect_q[t].size();
            expect_q[t].delete();
          end
          flits_skipped += flit_q.size();
          flit_q.delete();
        end
      end
    end
    if (n >= limit) begin
      $display("ERROR stream traffic did not drain: %0d pending, %0d packets to send", pending(),
               pkts_todo);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    for (int t = 0; t < 256; t++) begin
      pos[t] = 0;
      tid_busy[t] = 1'b0;
    end
  end

endmodule
