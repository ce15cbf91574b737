// Unit testbench of cd_pck with cd_crd and a far receiver model

module tb_cd_pck;

  localparam int NC = 5;
  localparam int SLOT_W = 128;
  localparam int BEAT_W = 512;
  localparam int RX_ROWS = 192;
  localparam int HDR_DELAY = 16;
  localparam int READ_DELAY = 16;
  localparam int WATCHDOG = 200000;
  localparam int C_RD = 0, C_WR = 1, C_RSP = 2, C_ST = 3, C_RAW = 4, C_B = 5, C_LM = 6;

  bit clk;
  bit lrst_n;
  bit link_up;
  bit link_init;
  bit fec_on;  // +FEC: slot 14 carries parity and stays empty
  int seed;
  int errors;
  longint cycle;

  always #1 clk = ~clk;

  // Configuration
  logic [NC*4-1:0] cfg_wrr;
  logic [NC*8-1:0] cfg_crd_alloc;
  logic [7:0] cfg_pool_cap;
  logic [15:0] cfg_crd_poll;
  logic [7:0] cfg_ack_coalesce;

  // Sources
  logic [NC-1:0] src_valid;
  logic [BEAT_W-1:0] src_data[NC];
  logic [2:0] src_cnt[NC];
  logic [NC-1:0] src_last;
  logic [6:0] src_len[NC];
  wire [NC-1:0] src_ready;
  logic [NC-1:0] nxt_valid;
  logic [BEAT_W-1:0] nxt_data[NC];
  logic [2:0] nxt_cnt[NC];
  logic [NC-1:0] nxt_last;
  logic [6:0] nxt_len[NC];
  wire [NC-1:0] nxt_ready;

  // RD offers no next beat and has no busy
  assign nxt_ready[C_RD] = 1'b0;
  logic [NC-1:0] src_busy;
  logic b_valid;
  logic [SLOT_W-1:0] b_data;
  wire b_ready;

  // Packer, credits, retry side
  wire lm_valid;
  wire [SLOT_W-1:0] lm_data;
  wire lm_ready;
  wire [NC*10-1:0] avail;
  wire [NC*10-1:0] avail_next;
  wire [NC-1:0] pck_busy;
  wire use_valid;
  wire [2:0] use_class;
  wire [6:0] use_slots;
  wire [NC-1:0] pck_starved;
  wire rtx_valid;
  wire [BEAT_W-1:0] rtx_data;
  wire [1:0] rtx_beat;
  logic rtx_ready;
  wire pck_idle;
  wire [NC-1:0] tx_msg;

  wire [NC*8-1:0] near_credits;
  wire [NC-1:0] near_starved;
  wire near_reclaim;
  wire near_owed;
  logic near_hdr_sent;
  logic near_hdr_valid;
  logic [NC*8-1:0] near_hdr_credits;
  logic [NC-1:0] near_hdr_starved;
  logic near_hdr_reclaim;
  wire near_idle;
  wire [NC*8-1:0] near_limit;

  // Far credit keeper
  wire [NC*8-1:0] far_credits;
  wire [NC-1:0] far_starved;
  wire far_reclaim;
  wire far_owed;
  logic far_hdr_sent;
  logic far_hdr_valid;
  logic [NC*8-1:0] far_hdr_credits;
  logic [NC-1:0] far_hdr_starved;
  logic far_hdr_reclaim;
  logic [NC-1:0] far_row_free;
  logic far_lm_valid;
  logic [SLOT_W-1:0] far_lm_data;
  wire [NC*8-1:0] far_limit;
  wire [NC*10-1:0] far_avail;
  wire far_lm_out_valid;
  wire [SLOT_W-1:0] far_lm_out_data;
  wire far_idle;

  cd_pck u_pck (
      .lclk             (clk),
      .lrst_n           (lrst_n),
      .axs_pck_rd_valid (src_valid[C_RD]),
      .axs_pck_rd_data  (src_data[C_RD]),
      .axs_pck_rd_cnt   (src_cnt[C_RD]),
      .axs_pck_rd_last  (src_last[C_RD]),
      .axs_pck_rd_len   (src_len[C_RD]),
      .pck_axs_rd_ready (src_ready[C_RD]),
      .axs_pck_wr_valid (src_valid[C_WR]),
      .axs_pck_wr_data  (src_data[C_WR]),
      .axs_pck_wr_cnt   (src_cnt[C_WR]),
      .axs_pck_wr_last  (src_last[C_WR]),
      .axs_pck_wr_len   (src_len[C_WR]),
      .pck_axs_wr_ready (src_ready[C_WR]),
      .axs_pck_wr_next_valid(nxt_valid[C_WR]),
      .axs_pck_wr_next_data(nxt_data[C_WR]),
      .axs_pck_wr_next_cnt(nxt_cnt[C_WR]),
      .axs_pck_wr_next_last(nxt_last[C_WR]),
      .axs_pck_wr_next_len(nxt_len[C_WR]),
      .pck_axs_wr_next_ready(nxt_ready[C_WR]),
      .axm_pck_rsp_valid(src_valid[C_RSP]),
      .axm_pck_rsp_data (src_data[C_RSP]),
      .axm_pck_rsp_cnt  (src_cnt[C_RSP]),
      .axm_pck_rsp_last (src_last[C_RSP]),
      .axm_pck_rsp_len  (src_len[C_RSP]),
      .pck_axm_rsp_ready(src_ready[C_RSP]),
      .axm_pck_rsp_next_valid(nxt_valid[C_RSP]),
      .axm_pck_rsp_next_data(nxt_data[C_RSP]),
      .axm_pck_rsp_next_cnt(nxt_cnt[C_RSP]),
      .axm_pck_rsp_next_last(nxt_last[C_RSP]),
      .axm_pck_rsp_next_len(nxt_len[C_RSP]),
      .pck_axm_rsp_next_ready(nxt_ready[C_RSP]),
      .axm_pck_b_valid  (b_valid),
      .axm_pck_b_data   (b_data),
      .pck_axm_b_ready  (b_ready),
      .stm_pck_st_valid (src_valid[C_ST]),
      .stm_pck_st_data  (src_data[C_ST]),
      .stm_pck_st_cnt   (src_cnt[C_ST]),
      .stm_pck_st_last  (src_last[C_ST]),
      .stm_pck_st_len   (src_len[C_ST]),
      .pck_stm_st_ready (src_ready[C_ST]),
      .stm_pck_st_next_valid(nxt_valid[C_ST]),
      .stm_pck_st_next_data(nxt_data[C_ST]),
      .stm_pck_st_next_cnt(nxt_cnt[C_ST]),
      .stm_pck_st_next_last(nxt_last[C_ST]),
      .stm_pck_st_next_len(nxt_len[C_ST]),
      .pck_stm_st_next_ready(nxt_ready[C_ST]),
      .stm_pck_raw_valid(src_valid[C_RAW]),
      .stm_pck_raw_data (src_data[C_RAW]),
      .stm_pck_raw_cnt  (src_cnt[C_RAW]),
      .stm_pck_raw_last (src_last[C_RAW]),
      .stm_pck_raw_len  (src_len[C_RAW]),
      .pck_stm_raw_ready(src_ready[C_RAW]),
      .stm_pck_raw_next_valid(nxt_valid[C_RAW]),
      .stm_pck_raw_next_data(nxt_data[C_RAW]),
      .stm_pck_raw_next_cnt(nxt_cnt[C_RAW]),
      .stm_pck_raw_next_last(nxt_last[C_RAW]),
      .stm_pck_raw_next_len(nxt_len[C_RAW]),
      .pck_stm_raw_next_ready(nxt_ready[C_RAW]),
      .axs_pck_wr_busy  (src_busy[C_WR]),
      .axm_pck_rsp_busy (src_busy[C_RSP]),
      .stm_pck_st_busy  (src_busy[C_ST]),
      .stm_pck_raw_busy (src_busy[C_RAW]),
      .crd_pck_lm_valid (lm_valid),
      .crd_pck_lm_data  (lm_data),
      .pck_crd_lm_ready (lm_ready),
      .trn_pck_wlm_valid(1'b0),
      .trn_pck_wlm_data ('0),
      .pck_trn_wlm_ready(),
      .crd_pck_avail    (avail),
      .crd_pck_avail_next(avail_next),
      .pck_crd_use_valid(use_valid),
      .pck_crd_use_class(use_class),
      .pck_crd_use_slots(use_slots),
      .pck_crd_starved  (pck_starved),
      .pck_crd_busy     (pck_busy),
      .pck_rtx_valid    (rtx_valid),
      .pck_rtx_data     (rtx_data),
      .pck_rtx_beat     (rtx_beat),
      .pck_rtx_wlm      (),
      .rtx_pck_ready    (rtx_ready),
      .trn_link_up      (link_up),
      .trn_link_init    (link_init),
      .trn_fec_on       (fec_on),
      .cfg_wrr          (cfg_wrr),
      .pck_pwr_idle     (pck_idle),
      .pck_pwr_backlog  (),
      .pck_reg_tx_msg   (tx_msg)
  );

  cd_crd u_crd (
      .lclk             (clk),
      .lrst_n           (lrst_n),
      .pck_crd_use_valid(use_valid),
      .pck_crd_use_class(use_class),
      .pck_crd_use_slots(use_slots),
      .pck_crd_starved  (pck_starved),
      .pck_crd_busy     (pck_busy),
      .crd_pck_avail    (avail),
      .crd_pck_avail_next(avail_next),
      .crd_pck_lm_valid (lm_valid),
      .crd_pck_lm_data  (lm_data),
      .pck_crd_lm_ready (lm_ready),
      .upk_crd_row_free ('0),
      .upk_crd_lm_valid (1'b0),
      .upk_crd_lm_data  ('0),
      .crd_upk_limit    (near_limit),
      .crd_rtx_credits  (near_credits),
      .crd_rtx_starved  (near_starved),
      .crd_rtx_reclaim  (near_reclaim),
      .crd_rtx_owed     (near_owed),
      .rtx_crd_hdr_sent (near_hdr_sent),
      .rtx_crd_hdr_valid(near_hdr_valid),
      .rtx_crd_credits  (near_hdr_credits),
      .rtx_crd_starved  (near_hdr_starved),
      .rtx_crd_reclaim  (near_hdr_reclaim),
      .trn_link_init    (link_init),
      .cfg_crd_alloc    (cfg_crd_alloc),
      .cfg_pool_cap     (cfg_pool_cap),
      .cfg_crd_poll     (cfg_crd_poll),
      .cfg_ack_coalesce (cfg_ack_coalesce),
      .crd_pwr_idle     (near_idle)
  );

  cd_crd u_far_crd (
      .lclk             (clk),
      .lrst_n           (lrst_n),
      .pck_crd_use_valid(1'b0),
      .pck_crd_use_class(3'd0),
      .pck_crd_use_slots(7'd0),
      .pck_crd_starved  ('0),
      .pck_crd_busy     ('0),
      .crd_pck_avail    (far_avail),
      .crd_pck_avail_next(),
      .crd_pck_lm_valid (far_lm_out_valid),
      .crd_pck_lm_data  (far_lm_out_data),
      .pck_crd_lm_ready (1'b1),
      .upk_crd_row_free (far_row_free),
      .upk_crd_lm_valid (far_lm_valid),
      .upk_crd_lm_data  (far_lm_data),
      .crd_upk_limit    (far_limit),
      .crd_rtx_credits  (far_credits),
      .crd_rtx_starved  (far_starved),
      .crd_rtx_reclaim  (far_reclaim),
      .crd_rtx_owed     (far_owed),
      .rtx_crd_hdr_sent (far_hdr_sent),
      .rtx_crd_hdr_valid(far_hdr_valid),
      .rtx_crd_credits  (far_hdr_credits),
      .rtx_crd_starved  (far_hdr_starved),
      .rtx_crd_reclaim  (far_hdr_reclaim),
      .trn_link_init    (link_init),
      .cfg_crd_alloc    (cfg_crd_alloc),
      .cfg_pool_cap     (cfg_pool_cap),
      .cfg_crd_poll     (cfg_crd_poll),
      .cfg_ack_coalesce (cfg_ack_coalesce),
      .crd_pwr_idle     (far_idle)
  );

  // ---------------------------------------------------------------------------
  // Message model, written from the header formats of the specification

  function automatic int msg_class(input logic [SLOT_W-1:0] hdr);
    case (hdr[7:0])
      8'h01: return C_RD;
      8'h02, 8'h03: return C_WR;
      8'h04: return C_RSP;
      8'h05: return C_B;
      8'h06: return C_ST;
      8'h07: return C_RAW;
      8'h08: return C_LM;
      default: return -1;
    endcase
  endfunction

  function automatic int side_slots(input int beats, input bit side);
    return side ? (beats + 1) / 2 : 0;
  endfunction

  function automatic int msg_len(input logic [SLOT_W-1:0] hdr);
    int beats, total;
    case (hdr[7:0])
      8'h01, 8'h05, 8'h08: return 1;
      8'h02: begin
        beats = int'(hdr[104:101]) + 1;
        return 1 + side_slots(beats, hdr[105]) + 4 * beats;
      end
      8'h03: begin
        beats = int'(hdr[11:8]) + 1;
        return 1 + side_slots(beats, hdr[12]) + 4 * beats;
      end
      8'h04: begin
        total = 0;
        for (int s = 0; s <= int'(hdr[9:8]); s++) total += int'(hdr[10+24*s+18+:4]) + 1;
        return 1 + 4 * total;
      end
      8'h06: begin
        beats = int'(hdr[35:32]) + 1;
        return 1 + side_slots(beats, hdr[36]) + 4 * beats;
      end
      8'h07: return 17;
      default: return -1;
    endcase
  endfunction

  function automatic logic [SLOT_W-1:0] rand_slot();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Generated messages: slots and side-slot count, per class
  logic [SLOT_W-1:0] gen_slots[$];
  int gen_side;

  int mode_max_beats;  // 16 for long messages
  bit mode_full_len;  // every ST message is 65 slots
  bit mode_no_side;  // no side slots

  task automatic make_msg(input int cls);
    logic [SLOT_W-1:0] hdr;
    int beats, nseg, total, len, seg_beats[4];
    bit side;
    gen_slots.delete();
    hdr = rand_slot();
    beats = mode_full_len ? 16 : 1 + ($urandom % mode_max_beats);
    side = (mode_full_len || mode_no_side) ? 1'b0 : ($urandom % 4 == 0);
    gen_side = 0;
    case (cls)
      C_RD: hdr[7:0] = 8'h01;
      C_WR: begin
        if (($urandom % 2) != 0) begin
          hdr[7:0] = 8'h02;
          hdr[104:101] = 4'(beats - 1);
          hdr[105] = side;
        end else begin
          hdr[7:0]  = 8'h03;
          hdr[11:8] = 4'(beats - 1);
          hdr[12]   = side;
        end
        gen_side = side_slots(beats, side);
      end
      C_RSP: begin
        nseg  = 1 + ($urandom % 4);
        total = 0;
        for (int s = 0; s < 4; s++) seg_beats[s] = 0;
        for (int s = 0; s < nseg; s++) begin
          seg_beats[s] = 1 + ($urandom % (16 / nseg));
          total += seg_beats[s];
        end
        hdr[7:0] = 8'h04;
        hdr[9:8] = 2'(nseg - 1);
        for (int s = 0; s < 4; s++)
        hdr[10+24*s+18+:4] = 4'(seg_beats[s] > 0 ? seg_beats[s] - 1 : 0);
        for (int b = 10 + 24 * nseg; b < SLOT_W; b++) hdr[b] = 1'b0;
      end
      C_ST: begin
        hdr[7:0] = 8'h06;
        hdr[35:32] = 4'(beats - 1);
        hdr[36] = side;
        gen_side = side_slots(beats, side);
      end
      default: hdr[7:0] = 8'h07;
    endcase
    len = msg_len(hdr);
    gen_slots.push_back(hdr);
    for (int i = 1; i < len; i++) gen_slots.push_back(rand_slot());
  endtask

  // ---------------------------------------------------------------------------
  // Source models

  logic [SLOT_W-1:0] src_q[NC][$];  // slots of queued messages, back to back
  int src_len_q[NC][$];
  int src_side_q[NC][$];
  logic [SLOT_W-1:0] exp_q[NC][$];  // expected slots at the far end
  int exp_len_q[NC][$];
  logic [SLOT_W-1:0] exp_b_q[$];
  logic [SLOT_W-1:0] b_q[$];

  int src_pos[NC];  // next slot of the message on the interface
  int src_gap[NC];
  bit src_idle[NC];  // the gap is idle time, not staging of the next message
  int gap_max;
  bit src_stop;

  task automatic queue_msg(input int cls);
    make_msg(cls);
    foreach (gen_slots[i]) begin
      src_q[cls].push_back(gen_slots[i]);
      exp_q[cls].push_back(gen_slots[i]);
    end
    src_len_q[cls].push_back(gen_slots.size());
    src_side_q[cls].push_back(gen_side);
    exp_len_q[cls].push_back(gen_slots.size());
  endtask

  // Beat of a message that starts at slot pos of the queue head. Slots are
  // packed densely, and behind a last beat of WR, RSP, ST or RAW the first
  // beat of the next queued message is offered beside it at join_pct percent.
  int join_pct;
  int joins;

  task automatic drive_beat(input int cls, input int pos);
    int len, cnt, next_len, next_cnt;
    len = src_len_q[cls][0];
    cnt = (len - pos) < 4 ? (len - pos) : 4;
    src_data[cls] <= '0;
    for (int i = 0; i < cnt; i++) src_data[cls][i*SLOT_W+:SLOT_W] <= src_q[cls][pos+i];
    src_cnt[cls]   <= 3'(cnt);
    src_last[cls]  <= (pos + cnt == len);
    src_len[cls]   <= 7'(len);
    src_valid[cls] <= 1'b1;
    nxt_valid[cls] <= 1'b0;
    if (pos + cnt == len && cls != C_RD &&
        src_len_q[cls].size() > 1 && !src_stop && ($urandom % 100) < join_pct) begin
      next_len = src_len_q[cls][1];
      next_cnt = next_len < 4 ? next_len : 4;
      nxt_data[cls] <= '0;
      for (int i = 0; i < next_cnt; i++)
      nxt_data[cls][i*SLOT_W+:SLOT_W] <= src_q[cls][len+i];
      nxt_cnt[cls]   <= 3'(next_cnt);
      nxt_last[cls]  <= (next_cnt == next_len);
      nxt_len[cls]   <= 7'(next_len);
      nxt_valid[cls] <= 1'b1;
    end
  endtask

  task automatic pop_msg(input int cls);
    repeat (src_len_q[cls][0]) void'(src_q[cls].pop_front());
    void'(src_len_q[cls].pop_front());
    void'(src_side_q[cls].pop_front());
    src_pos[cls] = 0;
  endtask

  task automatic reset_sources();
    for (int c = 0; c < NC; c++) begin
      src_q[c].delete();
      src_len_q[c].delete();
      src_side_q[c].delete();
      exp_q[c].delete();
      exp_len_q[c].delete();
      src_pos[c] = 0;
      src_gap[c] = 0;
      src_idle[c] = 0;
    end
    b_q.delete();
    exp_b_q.delete();
    src_valid <= '0;
    nxt_valid <= '0;
    src_busy  <= '0;
    b_valid   <= 1'b0;
  endtask

  int sent_cnt;
  always @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      if (nxt_ready[c] && !(nxt_valid[c] && src_valid[c] && src_ready[c] && src_last[c])) begin
        $display("ERROR cycle %0d: class %0d next beat taken without its last beat", cycle, c);
        errors++;
      end
      if (src_valid[c] && src_ready[c]) begin
        // Drop the beat just taken, and the joining first beat
        src_pos[c] += int'(src_cnt[c]);
        if (src_pos[c] == src_len_q[c][0]) begin
          pop_msg(c);
          if (nxt_valid[c] && nxt_ready[c]) begin
            joins++;
            src_pos[c] = int'(nxt_cnt[c]);
            if (src_pos[c] == src_len_q[c][0]) pop_msg(c);
          end
        end
        if (src_pos[c] != 0) begin
          drive_beat(c, src_pos[c]);
        end else begin
          src_valid[c] <= 1'b0;
          nxt_valid[c] <= 1'b0;
          src_gap[c] = gap_max == 0 ? 0 : $urandom % (gap_max + 1);
          src_idle[c] = ($urandom % 3) == 0;
          if (src_gap[c] == 0 && src_len_q[c].size() != 0 && !src_stop) drive_beat(c, 0);
        end
      end else if (!src_valid[c]) begin
        if (src_gap[c] > 0) src_gap[c]--;
        else if (src_len_q[c].size() != 0 && !src_stop) drive_beat(c, 0);
      end
      // Busy as a builder-fed source drives it: from the first staged beat
      // until the last beat is taken, and through a staging gap between two
      // messages, but not through idle time before a message arrives
      src_busy[c] <= c != C_RD && src_len_q[c].size() != 0 && !src_stop &&
          !(src_idle[c] && src_gap[c] > 0);
    end
    if (b_valid && b_ready) begin
      void'(b_q.pop_front());
      b_valid <= 1'b0;
    end else if (!b_valid && b_q.size() != 0 && !src_stop) begin
      b_valid <= 1'b1;
      b_data  <= b_q[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Header exchange between the two dies, fixed delay, in order

  typedef struct {
    longint due;
    logic [NC*8-1:0] credits;
    logic [NC-1:0] starved;
    logic reclaim;
  } hdr_t;
  hdr_t to_far_q[$];
  hdr_t to_near_q[$];
  int reverse_rate;  // percent of flit slots in which the far die sends a flit
  int near_ctrl_gap;
  int far_gap;
  longint near_ctrl_flits;
  longint far_hdrs;

  // Rows the far die has granted but not yet put in a header
  logic [NC*8-1:0] far_adv;
  int far_owed_cycles;

  // Cumulative grants seen at the near die, unwrapped
  longint grant_seen[NC];
  logic [7:0] grant_last[NC];

  always @(posedge clk) begin
    hdr_t h;
    bit   data_hdr;
    near_hdr_sent  <= 1'b0;
    far_hdr_sent   <= 1'b0;
    near_hdr_valid <= 1'b0;
    far_hdr_valid  <= 1'b0;
    if (lrst_n && link_up) begin
      // Near die: a data flit header goes out with beat 0, a control flit when owed
      data_hdr = rtx_valid && rtx_ready && rtx_beat == 2'd0;
      if (near_ctrl_gap > 0) near_ctrl_gap--;
      // The header takes the credits of the cycle in which cd_crd sees hdr_sent,
      // as cd_rtx does
      if (near_hdr_sent) begin
        h.due = cycle + HDR_DELAY;
        h.credits = near_credits;
        h.starved = near_starved;
        h.reclaim = near_reclaim;
        to_far_q.push_back(h);
      end
      if (data_hdr || (near_owed && near_ctrl_gap == 0)) begin
        near_hdr_sent <= 1'b1;
        if (!data_hdr) begin
          near_ctrl_flits++;
        end
        near_ctrl_gap = 4;
      end

      // Far die: reverse traffic or a control flit when owed
      if (far_gap > 0) far_gap--;
      if (far_hdr_sent) begin
        h.due = cycle + HDR_DELAY;
        h.credits = far_credits;
        h.starved = far_starved;
        h.reclaim = far_reclaim;
        to_near_q.push_back(h);
        far_adv = far_credits;
      end
      if (far_gap == 0 && (far_owed || ($urandom % 100) < reverse_rate)) begin
        far_hdr_sent <= 1'b1;
        far_hdrs++;
        far_gap = 4;
      end

      // An owed update must leave within the coalescing time, plus the model's flit gap
      if (far_credits != far_adv) far_owed_cycles++;
      else far_owed_cycles = 0;
      if (far_owed_cycles > int'(cfg_ack_coalesce) + 8) begin
        $display("ERROR cycle %0d: far credit update owed for %0d cycles", cycle, far_owed_cycles);
        errors++;
        far_owed_cycles = 0;
      end

      if (to_far_q.size() != 0 && to_far_q[0].due <= cycle) begin
        h = to_far_q.pop_front();
        far_hdr_valid   <= 1'b1;
        far_hdr_credits <= h.credits;
        far_hdr_starved <= h.starved;
        far_hdr_reclaim <= h.reclaim;
      end
      if (to_near_q.size() != 0 && to_near_q[0].due <= cycle) begin
        h = to_near_q.pop_front();
        near_hdr_valid   <= 1'b1;
        near_hdr_credits <= h.credits;
        near_hdr_starved <= h.starved;
        near_hdr_reclaim <= h.reclaim;
        for (int c = 0; c < NC; c++) begin
          grant_seen[c] += longint'(8'(h.credits[c*8+:8] - grant_last[c]));
          grant_last[c] = h.credits[c*8+:8];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Far receiver: flit parser, scoreboard, credit checks, consumers

  logic [SLOT_W-1:0] flit[16];
  int beat_expect;
  int cur_cls;  // class of the message being parsed, -1 between messages
  int cur_left;
  int cur_pos;
  longint arrived[NC];  // slots arrived per class
  longint released[NC];  // rows given back by credit release
  longint freed[NC];  // rows freed by the consumers
  longint readable[NC];  // slots the consumer may read
  longint read_cnt[NC];
  longint far_grant[NC];
  logic [7:0] far_grant_last[NC];
  longint arrive_q_time[NC][$];
  longint arrive_q_slots[NC][$];
  int read_rate[NC];  // percent of cycles in which a class consumer reads

  longint flits, real_slots, msgs_rx[NC], b_rx, lm_rx, peak_held[NC];
  logic [SLOT_W-1:0] lm_q[$];
  longint flits_mark, slots_mark;

  task automatic take_slot(input logic [SLOT_W-1:0] s, input bit is_hdr, input int cls);
    if (cls == C_B) begin
      if (exp_b_q.size() == 0) begin
        $display("ERROR cycle %0d: unexpected B slot %h", cycle, s);
        errors++;
      end else begin
        logic [SLOT_W-1:0] e;
        e = exp_b_q.pop_front();
        if (e !== s) begin
          $display("ERROR cycle %0d: B slot %h expected %h", cycle, s, e);
          errors++;
        end
      end
      b_rx++;
    end else if (cls == C_LM) begin
      lm_rx++;
      if (s[15:8] != 8'h01) begin
        $display("ERROR cycle %0d: LM subtype %h", cycle, s[15:8]);
        errors++;
      end
      for (int c = 0; c < NC; c++) released[c] += s[16+8*c+:8];
      lm_q.push_back(s);
    end else begin
      logic [SLOT_W-1:0] e;
      if (exp_q[cls].size() == 0) begin
        $display("ERROR cycle %0d: class %0d slot with nothing expected", cycle, cls);
        errors++;
      end else begin
        e = exp_q[cls].pop_front();
        if (e !== s) begin
          $display("ERROR cycle %0d: class %0d slot %h expected %h", cycle, cls, s, e);
          errors++;
        end
      end
      // The far parser drops a slot that starts a row once its row count has
      // reached cd_crd's limit, as cd_upk does
      if (arrived[cls] % 4 == 0 && 8'(arrived[cls] / 4) == far_limit[cls*8+:8]) begin
        $display("ERROR cycle %0d: class %0d starts row %0d at the far limit %0d", cycle, cls,
                 arrived[cls] / 4, far_limit[cls*8+:8]);
        errors++;
      end
      arrived[cls]++;
      // Credit check: slots used, released rows included, within the grant seen
      if (arrived[cls] + 4 * released[cls] > 4 * grant_seen[cls]) begin
        $display("ERROR cycle %0d: class %0d used %0d slots, granted %0d rows", cycle, cls,
                 arrived[cls] + 4 * released[cls], grant_seen[cls]);
        errors++;
      end
    end
  endtask

  task automatic parse_flit();
    bit ended;
    ended = 0;
    flits++;
    if (flit[15] !== '0) begin
      $display("ERROR cycle %0d: slot 15 not zero", cycle);
      errors++;
    end
    if (fec_on && flit[14] !== '0) begin
      $display("ERROR cycle %0d: slot 14 not zero with FEC on", cycle);
      errors++;
    end
    if (flit[0] === '0 && cur_cls < 0) begin
      $display("ERROR cycle %0d: empty flit", cycle);
      errors++;
    end
    for (int p = 0; p < (fec_on ? 14 : 15); p++) begin
      if (ended) begin
        if (flit[p] !== '0) begin
          $display("ERROR cycle %0d: slot %0d after end of flit not zero", cycle, p);
          errors++;
        end
      end else if (cur_left > 0) begin
        take_slot(flit[p], 0, cur_cls);
        real_slots++;
        cur_left--;
        if (cur_left == 0) cur_cls = -1;
      end else if (flit[p][7:0] == 8'h00) begin
        ended = 1;
      end else begin
        int cls, len;
        cls = msg_class(flit[p]);
        len = msg_len(flit[p]);
        if (cls < 0 || len < 1) begin
          $display("ERROR cycle %0d: bad opcode %h in slot %0d", cycle, flit[p][7:0], p);
          if (errors < 2) begin
            for (int q = 0; q < 15; q++) $display("  slot %0d %h", q, flit[q]);
            for (int c = 0; c < NC; c++)
            if (exp_q[c].size() != 0) $display("  class %0d head %h", c, exp_q[c][0]);
          end
          errors++;
          ended = 1;
        end else begin
          if (cls < NC) begin
            if (exp_len_q[cls].size() == 0 || exp_len_q[cls][0] != len) begin
              $display("ERROR cycle %0d: class %0d message of %0d slots not expected", cycle, cls,
                       len);
              errors++;
            end else begin
              void'(exp_len_q[cls].pop_front());
            end
            msgs_rx[cls]++;
          end
          take_slot(flit[p], 1, cls);
          real_slots++;
          cur_cls  = cls;
          cur_left = len - 1;
          if (cur_left == 0) cur_cls = -1;
        end
      end
    end
  endtask

  // Per-class arrival times so that the consumers read after the link delay
  longint arrived_at_flit_start[NC];

  always @(posedge clk) begin
    far_lm_valid <= 1'b0;
    far_row_free <= '0;
    if (lrst_n) begin
      if (lm_q.size() != 0) begin
        far_lm_valid <= 1'b1;
        far_lm_data  <= lm_q.pop_front();
      end
      if (rtx_valid && rtx_ready) begin
        if (int'(rtx_beat) != beat_expect) begin
          $display("ERROR cycle %0d: beat %0d expected %0d", cycle, rtx_beat, beat_expect);
          errors++;
        end
        for (int i = 0; i < 4; i++) flit[int'(rtx_beat)*4+i] = rtx_data[i*SLOT_W+:SLOT_W];
        beat_expect = (beat_expect + 1) % 4;
        if (rtx_beat == 2'd3) begin
          for (int c = 0; c < NC; c++) arrived_at_flit_start[c] = arrived[c];
          parse_flit();
          for (int c = 0; c < NC; c++) begin
            if (arrived[c] != arrived_at_flit_start[c]) begin
              arrive_q_time[c].push_back(cycle + READ_DELAY);
              arrive_q_slots[c].push_back(arrived[c]);
            end
          end
        end
      end

      // Consumers read up to four slots a cycle and free whole rows
      for (int c = 0; c < NC; c++) begin
        while (arrive_q_time[c].size() != 0 && arrive_q_time[c][0] <= cycle) begin
          void'(arrive_q_time[c].pop_front());
          readable[c] = arrive_q_slots[c].pop_front();
        end
        if (($urandom % 100) < read_rate[c]) begin
          read_cnt[c] += (readable[c] - read_cnt[c]) < 4 ? (readable[c] - read_cnt[c]) : 4;
        end
        if (read_cnt[c] / 4 > freed[c]) begin
          far_row_free[c] <= 1'b1;
          freed[c]++;
        end
      end

      // The far receiver never promises more rows than it has
      begin
        longint held;
        held = 0;
        for (int c = 0; c < NC; c++) begin
          far_grant[c] += longint'(8'(far_credits[c*8+:8] - far_grant_last[c]));
          far_grant_last[c] = far_credits[c*8+:8];
          held += far_grant[c] - freed[c] - released[c];
          if (link_up && far_grant[c] - freed[c] - released[c] > peak_held[c])
            peak_held[c] = far_grant[c] - freed[c] - released[c];
        end
        if (link_up && held > RX_ROWS) begin
          $display("ERROR cycle %0d: far receiver promised %0d rows of %0d", cycle, held, RX_ROWS);
          if (errors < 3)
            for (int c = 0; c < NC; c++)
            $display(
                "  class %0d grant %0d freed %0d released %0d arrived %0d read %0d",
                c,
                far_grant[c],
                freed[c],
                released[c],
                arrived[c],
                read_cnt[c]
            );
          errors++;
        end
      end
    end
  end

  // No transfer accepted while the link is down or in reset
  always @(posedge clk) begin
    if ((!link_up || !lrst_n) && ((src_valid & src_ready) != 0 || (b_valid && b_ready))) begin
      $display("ERROR cycle %0d: transfer accepted while the link is down", cycle);
      errors++;
    end
  end

  // Random retry-side backpressure
  int ready_rate;
  always @(posedge clk) rtx_ready <= link_up && (($urandom % 100) < ready_rate);

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Phases

  task automatic clear_model();
    to_far_q.delete();
    to_near_q.delete();
    lm_q.delete();
    beat_expect = 0;
    cur_cls = -1;
    cur_left = 0;
    far_adv = '0;
    far_owed_cycles = 0;
    for (int c = 0; c < NC; c++) begin
      arrived[c] = 0;
      released[c] = 0;
      freed[c] = 0;
      readable[c] = 0;
      read_cnt[c] = 0;
      // Called one cycle after the init pulse, when the far grant is the allocation
      far_grant[c] = longint'(far_credits[c*8+:8]);
      far_grant_last[c] = far_credits[c*8+:8];
      grant_seen[c] = 0;
      grant_last[c] = 0;
      arrive_q_time[c].delete();
      arrive_q_slots[c].delete();
    end
  endtask

  // Link bring-up: init pulse while the link is down, then up
  task automatic link_start();
    link_up = 0;
    @(posedge clk);
    link_init <= 1;
    @(posedge clk);
    link_init <= 0;
    @(posedge clk);
    clear_model();
    repeat (2) @(posedge clk);
    link_up <= 1;
  endtask

  function automatic bit all_done();
    for (int c = 0; c < NC; c++) if (exp_q[c].size() != 0) return 0;
    return exp_b_q.size() == 0;
  endfunction

  task automatic wait_done(input string name, input int limit);
    int n;
    n = 0;
    while (!all_done() && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (!all_done()) begin
      $display("ERROR %s: watchdog after %0d cycles, messages still expected", name, n);
      for (int c = 0; c < NC; c++) $display("  class %0d: %0d slots missing", c, exp_q[c].size());
      errors++;
    end
  endtask

  task automatic add_b(input int n);
    for (int i = 0; i < n; i++) begin
      logic [SLOT_W-1:0] s;
      s = rand_slot();
      s[7:0] = 8'h05;
      b_q.push_back(s);
      exp_b_q.push_back(s);
    end
  endtask

  // Phase A: one class of 65-slot messages, everything else idle
  task automatic phase_stream(input int nmsg);
    longint start, first_beat, last_hdr, bubbles, window_cycles, flits0, slots0;
    bit seen;
    mode_full_len = 1;
    gap_max = 0;
    ready_rate = 100;
    reverse_rate = 100;
    for (int c = 0; c < NC; c++) read_rate[c] = 100;
    for (int i = 0; i < nmsg; i++) queue_msg(C_ST);
    start = cycle;
    flits0 = flits;
    slots0 = real_slots;
    bubbles = 0;
    window_cycles = 0;
    seen = 0;
    // Count idle output cycles while the source still has whole messages waiting,
    // after the first lent credits had time to arrive
    while (src_len_q[C_ST].size() > 2) begin
      @(posedge clk);
      if (cycle - start > 400) begin
        window_cycles++;
        if (!rtx_valid) bubbles++;
      end
    end
    wait_done("stream", 20000);
    $display("stream: %0d messages of 65 slots, %0d flits, slot efficiency %0.1f percent", nmsg,
             flits - flits0, 100.0 * (real_slots - slots0) / (15.0 * (flits - flits0)));
    $display("stream: %0d idle output cycles in a window of %0d busy cycles", bubbles,
             window_cycles);
    $display("stream: peak rows held by ST at the far receiver %0d (dedicated %0d)",
             peak_held[C_ST], cfg_crd_alloc[C_ST*8+:8]);
    if (bubbles != 0) begin
      $display("ERROR stream: %0d bubbles between flits with the source busy", bubbles);
      errors++;
    end
    if (window_cycles < 1000) begin
      $display("ERROR stream: measuring window too short (%0d cycles)", window_cycles);
      errors++;
    end
    mode_full_len = 0;
  endtask

  // Phase B: random traffic on all classes
  task automatic phase_random(input string name, input int nmsg, input int rrate);
    $display("%s: starts at cycle %0d", name, cycle);
    mode_max_beats = 16;
    gap_max = 6;
    ready_rate = rrate;
    reverse_rate = 20;
    for (int c = 0; c < NC; c++) read_rate[c] = 20 + $urandom % 81;
    for (int i = 0; i < nmsg; i++) begin
      queue_msg($urandom % NC);
      if ($urandom % 4 == 0) add_b(1);
    end
  endtask

  // Short flits that waited for a stream's next message
  longint held_cycles;
  always @(posedge clk) begin
    if (lrst_n && link_up && u_pck.u_flit.pck_close_wait && !u_pck.u_flit.pck_flit_active_s3 &&
        u_pck.u_flit.pck_out_load)
      held_cycles++;
  end

  // ---------------------------------------------------------------------------
  // Round robin at a join. WR (weight 2) streams messages of five or six
  // slots, each first beat joined to the last beat of the one before, so WR
  // spends its weight at every second boundary. ST offers its header for the
  // first time in the cycle in which WR, with its weight spent, offers a last
  // beat and a join. ST has two dedicated rows, so it has no room for its
  // largest message, but its own message of five slots fits. WR has 100 rows, enough to
  // keep its room through the credit loop. By the round robin ST is the
  // next class to start a message, and WR starts none before it.

  bit fair_arm;
  bit fair_check;
  bit fair_count;
  int fair_hits;
  int fair_wr_between;
  int fair_worst;

  always @(negedge clk) begin
    if (fair_count && use_valid) begin
      if (int'(use_class) == C_ST) begin
        fair_count = 0;
        if (fair_wr_between > fair_worst) fair_worst = fair_wr_between;
        if (fair_wr_between != 0) begin
          $display("ERROR cycle %0d: WR started %0d messages with its weight spent while ST waited",
                   cycle, fair_wr_between);
          errors++;
        end
      end else if (int'(use_class) == C_WR) begin
        fair_wr_between++;
      end
    end
    if (fair_check) begin
      // The cycle after the arming one: is this the case we wanted?
      fair_check = 0;
      if (src_valid[C_ST] && nxt_valid[C_WR] && u_pck.pck_cont_take_s1 &&
          u_pck.pck_cont_last_s1 && u_pck.pck_cur_class_s1 == 3'(C_WR) &&
          u_pck.pck_room_q[C_WR] && u_pck.u_wrr.wrr_left == 4'd0 && !lm_valid && !b_valid &&
          !u_pck.pck_fits_s1[C_ST] && u_pck.pck_len_fit_next[C_ST]) begin
        fair_hits++;
        fair_count = 1;
        fair_wr_between = 0;
      end
    end
    if (fair_arm && lrst_n && link_up && u_pck.pck_merge_s1 &&
        u_pck.pck_cur_class_s1 == 3'(C_WR) && u_pck.u_wrr.wrr_left == 4'd1 &&
        u_pck.pck_room_next[C_WR] && u_pck.u_flit.pck_fill_next <= 6'd24) begin
      // ST's header goes on the interface at the next edge
      mode_no_side = 1;
      queue_msg(C_ST);
      mode_no_side = 0;
      fair_arm   = 0;
      fair_check = 1;
    end
  end

  // Keep WR's queue long, so that it joins at every boundary
  task automatic feed_wr();
    while (src_len_q[C_WR].size() < 8) queue_msg(C_WR);
    @(posedge clk);
  endtask

  task automatic phase_join_fair(input int want, input int tries);
    int n, attempt;
    mode_max_beats = 1;
    gap_max = 0;
    join_pct = 100;
    ready_rate = 100;
    reverse_rate = 100;
    for (int c = 0; c < NC; c++) read_rate[c] = 100;
    for (attempt = 0; attempt < tries && fair_hits < want; attempt++) begin
      // ST's rows come back from the far receiver first. A part row stays
      // held at the far side, so five slots are all that can be counted on.
      n = 0;
      while (avail[C_ST*10+:10] < 10'd5 && n < 2000) begin
        feed_wr();
        n++;
      end
      repeat (1 + $urandom % 8) feed_wr();
      fair_arm = 1;
      n = 0;
      while (fair_arm && n < 2000) begin
        feed_wr();
        n++;
      end
      if (fair_arm) begin
        $display("ERROR join_fair: WR never joined with one message of its weight left");
        errors++;
        fair_arm = 0;
        break;
      end
      n = 0;
      while ((fair_check || fair_count || exp_q[C_ST].size() != 0) && n < 2000) begin
        feed_wr();
        n++;
      end
      if (fair_count) begin
        $display("ERROR join_fair: ST did not start within 2000 cycles");
        errors++;
        fair_count = 0;
      end
    end
    wait_done("join_fair", 20000);
    $display("join_fair: %0d of %0d attempts reached the case, at most %0d WR messages ahead of ST",
             fair_hits, attempt, fair_worst);
    if (fair_hits < want) begin
      $display("ERROR join_fair: the case was reached %0d times, %0d wanted", fair_hits, want);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Round robin order. WR (weight 3) and ST (weight 2) keep long queues of
  // short messages, each first beat offered beside the last beat before it,
  // and both have rows to spare. By the round robin the two then take turns
  // in runs of exactly their weights. The first two runs are not judged,
  // because a header offered for the first time has no length fit yet.

  bit order_on;
  int order_class;
  int order_len;
  int order_runs;

  always @(negedge clk) begin
    if (order_on && use_valid) begin
      if (int'(use_class) == order_class) begin
        order_len++;
      end else begin
        if (order_class >= 0) begin
          if (order_runs >= 2 && order_len != int'(cfg_wrr[order_class*4+:4])) begin
            $display("ERROR cycle %0d: class %0d started %0d messages in a row, weight %0d",
                     cycle, order_class, order_len, cfg_wrr[order_class*4+:4]);
            errors++;
          end
          order_runs++;
        end
        order_class = int'(use_class);
        order_len = 1;
      end
    end
  end

  task automatic phase_wrr_order(input int want);
    int n;
    mode_max_beats = 1;
    mode_no_side = 1;
    gap_max = 0;
    join_pct = 100;
    ready_rate = 100;
    reverse_rate = 100;
    for (int c = 0; c < NC; c++) read_rate[c] = 100;
    order_class = -1;
    order_len = 0;
    order_runs = 0;
    order_on = 1;
    n = 0;
    while (order_runs < want && n < 20000) begin
      while (src_len_q[C_WR].size() < 8) queue_msg(C_WR);
      while (src_len_q[C_ST].size() < 8) queue_msg(C_ST);
      @(posedge clk);
      n++;
    end
    order_on = 0;
    mode_no_side = 0;
    wait_done("wrr_order", 20000);
    $display("wrr_order: %0d runs of WR and ST in %0d cycles", order_runs, n);
    if (order_runs < want) begin
      $display("ERROR wrr_order: %0d runs seen, %0d wanted", order_runs, want);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // First credit update. Every dedicated allocation is below a largest
  // message (RD 0, WR 18, RSP 16, ST 18, RAW 4 rows), so after a link
  // initialisation no class is owed a largest message and nothing has been
  // received. Both receivers then owe their first grant as a small update,
  // which waits for the coalescing time.

  bit first_on;
  int first_age;
  int first_owed_at;

  always @(posedge clk) begin
    if (first_on) begin
      if (link_init) begin
        first_age = 0;
        first_owed_at = -1;
      end else if (first_age >= 0) begin
        first_age++;
        if ((near_owed || far_owed) && first_owed_at < 0) begin
          first_owed_at = first_age;
          if (first_age <= int'(cfg_ack_coalesce)) begin
            $display("ERROR cycle %0d: control flit owed %0d cycles after link initialisation,%s%0d",
                     cycle, first_age, " coalescing time ", cfg_ack_coalesce);
            errors++;
          end
        end
      end
    end
  end

  // Between reset and the first link initialisation nothing has been granted,
  // so the model owes nothing: no control flit is asked for and both credit
  // keepers report idle
  task automatic phase_crd_reset(input int n);
    repeat (n) begin
      @(negedge clk);
      if (near_owed || far_owed || !near_idle || !far_idle) begin
        $display("ERROR cycle %0d: before link initialisation owed %0b %0b, idle %0b %0b", cycle,
                 near_owed, far_owed, near_idle, far_idle);
        errors++;
        break;
      end
    end
  endtask

  task automatic phase_crd_first(input int tries);
    reverse_rate = 0;
    for (int t = 0; t < tries; t++) begin
      first_age = -1;
      first_on = 1;
      link_start();
      repeat (100) @(posedge clk);
      if (first_owed_at < 0) begin
        $display("ERROR crd_first_update: no control flit owed within 100 cycles of %s",
                 "link initialisation");
        errors++;
      end else begin
        $display("crd_first_update: control flit owed %0d cycles after link initialisation",
                 first_owed_at);
      end
      first_on = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Poll of a starved sender. ST has two dedicated rows and the far die sends
  // no traffic of its own, so once the near credits are settled nothing is
  // owed either way. A 65-slot ST message then starves, and only the near
  // poll timer can carry the starved flag across: a control flit must be owed
  // about cfg_crd_poll cycles after the flag rises, and the far die's loan
  // must then let the message through.

  localparam int POLL_SLACK = 4;
  bit poll_on;
  longint poll_starved_at;
  longint poll_owed_at;

  always @(posedge clk) begin
    if (poll_on) begin
      if (poll_starved_at < 0 && pck_starved[C_ST]) poll_starved_at = cycle;
      if (poll_starved_at >= 0 && poll_owed_at < 0 && near_owed) poll_owed_at = cycle;
    end
  end

  task automatic phase_crd_poll(input int rounds);
    longint delay;
    mode_full_len = 1;
    gap_max = 0;
    ready_rate = 100;
    reverse_rate = 0;
    for (int c = 0; c < NC; c++) read_rate[c] = 100;
    for (int r = 0; r < rounds; r++) begin
      if (r > 0) link_start();
      repeat (200) @(posedge clk);
      if (near_owed || far_owed) begin
        $display("ERROR cycle %0d: crd_poll: update owed before ST starves", cycle);
        errors++;
      end
      poll_starved_at = -1;
      poll_owed_at = -1;
      poll_on = 1;
      queue_msg(C_ST);
      wait_done("crd_poll", 4000);
      poll_on = 0;
      delay = poll_owed_at - poll_starved_at;
      if (poll_starved_at < 0) begin
        $display("ERROR crd_poll: ST never starved with %0d dedicated rows",
                 cfg_crd_alloc[C_ST*8+:8]);
        errors++;
      end else if (poll_owed_at < 0) begin
        $display("ERROR crd_poll: no control flit owed for the starved ST class");
        errors++;
      end else if (delay < longint'(cfg_crd_poll) - POLL_SLACK ||
                   delay > longint'(cfg_crd_poll) + POLL_SLACK) begin
        $display("ERROR crd_poll: control flit owed %0d cycles after ST starved, poll time %0d",
                 delay, cfg_crd_poll);
        errors++;
      end else begin
        $display("crd_poll: control flit owed %0d cycles after ST starved, poll time %0d", delay,
                 cfg_crd_poll);
      end
    end
    mode_full_len = 0;
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    fec_on = $test$plusargs("FEC");
    void'($urandom(seed));
    $display("tb_cd_pck: test %s seed %0d", test_name, seed);
    if (test_name != "all" && test_name != "join_fair" && test_name != "wrr_order" &&
        test_name != "crd_first_update" && test_name != "crd_poll") begin
      $display("TEST FAILED: no case %s", test_name);
      $finish;
    end
    errors  = 0;
    held_cycles = 0;
    fair_arm = 0;
    fair_check = 0;
    fair_count = 0;
    fair_hits = 0;
    fair_worst = 0;
    order_on = 0;
    first_on = 0;
    poll_on = 0;
    cfg_wrr = '0;
    for (int c = 0; c < NC; c++) cfg_wrr[c*4+:4] = 4'(1 + $urandom % 4);
    cfg_crd_alloc = {8'd5, 8'd19, 8'd17, 8'd19, 8'd1};
    if (test_name == "join_fair") begin
      cfg_wrr = {4'd1, 4'd1, 4'd1, 4'd2, 4'd1};
      cfg_crd_alloc[C_ST*8+:8] = 8'd2;
      cfg_crd_alloc[C_WR*8+:8] = 8'd100;
    end
    if (test_name == "wrr_order") begin
      cfg_wrr = {4'd1, 4'd2, 4'd1, 4'd3, 4'd1};
      cfg_crd_alloc = {8'd5, 8'd60, 8'd17, 8'd60, 8'd1};
    end
    if (test_name == "crd_first_update") begin
      cfg_crd_alloc = {8'd4, 8'd18, 8'd16, 8'd18, 8'd0};
    end
    if (test_name == "crd_poll") begin
      cfg_crd_alloc[C_ST*8+:8] = 8'd2;
    end
    cfg_pool_cap = 8'd96;
    cfg_crd_poll = 16'd64;
    cfg_ack_coalesce = 8'd8;
    src_valid = '0;
    nxt_valid = '0;
    join_pct = 80;
    joins = 0;
    b_valid = 0;
    src_stop = 0;
    rtx_ready = 0;
    ready_rate = 100;
    mode_max_beats = 16;
    mode_full_len = 0;
    mode_no_side = 0;
    gap_max = 0;
    link_up = 0;
    link_init = 0;
    for (int c = 0; c < NC; c++) begin
      src_data[c]  = '0;
      src_cnt[c]   = '0;
      src_len[c]   = '0;
      src_last[c]  = 0;
      nxt_data[c]  = '0;
      nxt_cnt[c]   = '0;
      nxt_len[c]   = '0;
      nxt_last[c]  = 0;
      read_rate[c] = 100;
      peak_held[c] = 0;
      msgs_rx[c]   = 0;
    end
    reset_sources();
    clear_model();

    lrst_n = 0;
    repeat (5) @(posedge clk);
    lrst_n <= 1;
    if (test_name == "crd_first_update") phase_crd_reset(50);
    link_start();

    if (test_name == "join_fair") begin
      phase_join_fair(8, 40);
    end else if (test_name == "wrr_order") begin
      phase_wrr_order(40);
    end else if (test_name == "crd_first_update") begin
      phase_crd_first(3);
    end else if (test_name == "crd_poll") begin
      phase_crd_poll(3);
    end else begin
      run_all();
    end

    repeat (50) @(posedge clk);
    $display("joined first beats: %0d", joins);
    if (joins == 0 && test_name != "crd_first_update" && test_name != "crd_poll") begin
      $display("ERROR: no first beat joined a last beat");
      errors++;
    end
    if (!pck_idle) begin
      $display("ERROR: packer not idle at the end");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  task automatic run_all();
    // Throughput with one busy class
    phase_stream(200);

    // Random traffic with backpressure
    flits_mark = flits;
    slots_mark = real_slots;
    phase_random("random", 600, 70);
    wait_done("random", 60000);
    $display("random: %0d flits, slot efficiency %0.1f percent", flits - flits_mark,
             100.0 * (real_slots - slots_mark) / (15.0 * (flits - flits_mark)));
    $display("random: delivered RD %0d WR %0d RSP %0d ST %0d RAW %0d, B %0d, LM %0d", msgs_rx[C_RD],
             msgs_rx[C_WR], msgs_rx[C_RSP], msgs_rx[C_ST], msgs_rx[C_RAW], b_rx, lm_rx);

    // Slow consumers so that classes starve, lend and reclaim
    for (int c = 0; c < NC; c++) read_rate[c] = 5 + $urandom % 20;
    phase_random("starve", 400, 100);
    for (int c = 0; c < NC; c++) read_rate[c] = 5 + $urandom % 20;
    wait_done("starve", 100000);
    $display("starve: LM %0d, peak rows held RD %0d WR %0d RSP %0d ST %0d RAW %0d", lm_rx,
             peak_held[0], peak_held[1], peak_held[2], peak_held[3], peak_held[4]);
    // Slow consumers make every class borrow beyond its own rows
    for (int c = 0; c < NC; c++) begin
      if (peak_held[c] <= longint'(cfg_crd_alloc[c*8+:8])) begin
        $display("ERROR: class %0d never held more than its %0d dedicated rows", c,
                 cfg_crd_alloc[c*8+:8]);
        errors++;
      end
    end

    // Link loss in mid-traffic, then traffic again from the first cycle
    phase_random("init", 300, 70);
    repeat (300 + $urandom % 200) @(posedge clk);
    src_stop = 1;
    link_up <= 0;
    @(posedge clk);
    src_valid <= '0;
    nxt_valid <= '0;
    b_valid   <= 0;
    @(posedge clk);
    reset_sources();
    link_start();
    src_stop = 0;
    phase_random("after init", 200, 70);
    wait_done("after init", 60000);

    // Reset of the near die in mid-traffic
    phase_random("reset", 300, 70);
    repeat (300 + $urandom % 200) @(posedge clk);
    src_stop = 1;
    lrst_n <= 0;
    link_up <= 0;
    src_valid <= '0;
    nxt_valid <= '0;
    b_valid <= 0;
    repeat (3) @(posedge clk);
    reset_sources();
    lrst_n <= 1;
    src_stop = 0;
    phase_random("after reset", 200, 70);
    link_start();
    wait_done("after reset", 60000);

    $display("cycles a short flit waited for a stream: %0d", held_cycles);
    if (held_cycles == 0) begin
      $display("ERROR: no short flit waited for a busy stream");
      errors++;
    end
  endtask

  initial begin
    #(2 * WATCHDOG * 4);
    $display("ERROR: global watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
