// Message builder and emission stage behind cd_seg_stage. A message is read
// from the staging RAMs one group a cycle (a side row or a data beat), and the
// emission stage packs header, side slots and data densely into beats of four
// slots. The beats wait in an eight-entry queue of small RAMs, one per slot,
// kept twice so that the head and the entry behind it are read in the same
// cycle and the packer can take the last beat of one message and the first
// beat of the next together. A beat can be offered two cycles after it is
// written.

module cd_msg_build #(
    parameter integer SIDE      = 1,
    parameter integer LOW_BEATS = 1
) (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         bld_flush,
    input  wire         msg_valid,
    output wire         msg_ready,
    input  wire [127:0] msg_hdr,
    input  wire [  3:0] msg_side_cnt,
    input  wire [  2:0] msg_side_slot,
    input  wire [  5:0] msg_start,
    input  wire [  3:0] msg_beats,
    output wire         data_rd_en,
    output wire [  5:0] data_rd_addr,
    input  wire [511:0] data_rd_data,
    output wire         side_rd_en,
    output wire [  3:0] side_rd_addr,
    input  wire [511:0] side_rd_data,
    output wire         out_valid,
    output wire [511:0] out_data,
    output wire [  2:0] out_cnt,
    output wire         out_last,
    output wire [  6:0] out_len,
    input  wire         out_ready,
    output wire         next_valid,
    output wire [511:0] next_data,
    output wire [  2:0] next_cnt,
    output wire         next_last,
    output wire [  6:0] next_len,
    input  wire         next_ready,
    output wire         bld_low,
    output wire         bld_busy
);

  localparam integer DEPTH = 8;
  localparam [3:0] ISSUE_LIMIT = 4'd6;

  // Issue stage
  reg             bld_active;
  reg             bld_side_tail;
  reg     [  2:0] bld_slot;
  reg     [  2:0] bld_tail_cnt;
  reg     [  5:0] bld_addr;
  reg     [  3:0] bld_left;
  wire            bld_credit;
  wire            bld_issue;
  wire            bld_start_msg;
  wire            bld_start_side;
  wire            bld_side_issue;
  wire            bld_data_issue;
  wire            bld_data_first;
  wire    [  6:0] msg_len;
  reg     [  2:0] bld_group_cnt;
  reg             bld_group_last;

  // Emission stage
  reg             emt_valid_s1;
  reg             emt_side_s1;
  reg     [  2:0] emt_cnt_s1;
  reg             emt_end_s1;
  reg     [  6:0] emt_len_s1;
  reg             emt_dense_s1;
  reg     [  1:0] emt_pos_s1;
  reg             emt_open_first_s1;
  wire    [  3:0] emt_total;
  wire            emt_write;
  wire            emt_push0;
  wire            emt_push1;
  wire            emt_full_beat;
  reg     [511:0] emt_rot;
  reg     [  3:0] emt_open_mask;
  reg     [  3:0] emt_spill_mask;
  integer         slot;
  integer         group_slot;

  // Beat queue
  reg     [  2:0] q_cnt              [0:DEPTH-1];
  reg             q_last             [0:DEPTH-1];
  reg             q_first            [0:DEPTH-1];
  reg             q_dense            [0:DEPTH-1];
  reg     [  6:0] q_len              [0:DEPTH-1];
  reg     [  3:0] q_wr_ptr;
  reg     [  3:0] q_wr_ptr_d;
  reg     [  3:0] q_rd_ptr;
  wire    [  3:0] q_count;
  wire    [  3:0] q_avail;
  wire    [  2:0] q_wr_ptr1;
  wire    [  2:0] q_rd_ptr1;
  wire    [  2:0] q_rd_next;
  wire    [  2:0] q_rd_next1;
  wire    [  2:0] q_hdr_addr;
  wire    [  2:0] q_head;
  wire    [  2:0] q_head1;
  wire    [  2:0] q_head2;
  wire            q_out_follow;
  wire            q_next_follow;
  wire            q_pop0;
  wire            q_pop1;
  wire    [  1:0] q_pushes;
  wire    [  1:0] q_pops;
  wire    [127:0] q_out_hdr;
  wire    [511:0] q_out_slots;
  wire    [127:0] q_next_hdr;
  wire    [511:128] q_next_slots;
  integer         entry;
  genvar          copy_slot;

  // Issue, one group a cycle while the queue has room for two more beats
  // behind the group in flight
  assign bld_credit = ({q_count[3:0]} + {2'd0, emt_valid_s1, 1'b0}) <= ISSUE_LIMIT;
  assign bld_issue = bld_credit & ~bld_flush;
  assign bld_start_msg = ~bld_active & msg_valid & bld_issue;
  assign msg_ready = ~bld_active & bld_issue;
  assign bld_start_side = (SIDE != 0) && (msg_side_cnt != 4'd0);
  assign bld_side_issue = bld_start_msg ? bld_start_side : (bld_active & bld_side_tail & bld_issue);
  assign bld_data_first = bld_start_msg & ~bld_start_side;
  assign bld_data_issue = bld_data_first | (bld_active & ~bld_side_tail & bld_issue);
  assign msg_len = 7'd5 + {3'd0, msg_side_cnt} + {1'b0, msg_beats, 2'b00};

  assign data_rd_en = bld_data_issue;
  assign data_rd_addr = bld_data_first ? msg_start : bld_addr;
  assign side_rd_en = bld_side_issue;
  assign side_rd_addr = bld_start_msg ? {msg_side_slot, 1'b0} : {bld_slot, 1'b1};

  always @(*) begin
    if (bld_start_msg) begin
      if (bld_start_side) begin
        bld_group_cnt  = (msg_side_cnt > 4'd4) ? 3'd4 : msg_side_cnt[2:0];
        bld_group_last = 1'b0;
      end else begin
        bld_group_cnt  = 3'd4;
        bld_group_last = (msg_beats == 4'd0);
      end
    end else if (bld_side_tail) begin
      bld_group_cnt  = bld_tail_cnt;
      bld_group_last = 1'b0;
    end else begin
      bld_group_cnt  = 3'd4;
      bld_group_last = (bld_left == 4'd0);
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      bld_active    <= 1'b0;
      bld_side_tail <= 1'b0;
      bld_slot      <= 3'd0;
      bld_tail_cnt  <= 3'd0;
      bld_addr      <= 6'd0;
      bld_left      <= 4'd0;
    end else if (bld_flush) begin
      bld_active    <= 1'b0;
      bld_side_tail <= 1'b0;
    end else if (bld_start_msg) begin
      bld_slot     <= msg_side_slot;
      bld_tail_cnt <= msg_side_cnt[2:0] - 3'd4;
      if (bld_start_side) begin
        bld_active    <= 1'b1;
        bld_side_tail <= (msg_side_cnt > 4'd4);
        bld_addr      <= msg_start;
        bld_left      <= msg_beats;
      end else begin
        bld_active    <= (msg_beats != 4'd0);
        bld_side_tail <= 1'b0;
        bld_addr      <= msg_start + 6'd1;
        bld_left      <= msg_beats - 4'd1;
      end
    end else if (bld_active && bld_issue) begin
      if (bld_side_tail) begin
        bld_side_tail <= 1'b0;
      end else begin
        bld_addr <= bld_addr + 6'd1;
        bld_left <= bld_left - 4'd1;
        if (bld_left == 4'd0) begin
          bld_active <= 1'b0;
        end
      end
    end
  end

  // Emission stage registers
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      emt_valid_s1 <= 1'b0;
      emt_side_s1  <= 1'b0;
      emt_cnt_s1   <= 3'd0;
      emt_end_s1   <= 1'b0;
      emt_len_s1   <= 7'd0;
      emt_dense_s1 <= 1'b0;
    end else begin
      emt_valid_s1 <= (bld_side_issue | bld_data_issue) & ~bld_flush;
      emt_side_s1  <= bld_side_issue;
      emt_cnt_s1   <= bld_group_cnt;
      emt_end_s1   <= bld_group_last;
      if (bld_start_msg) begin
        emt_len_s1   <= msg_len;
        emt_dense_s1 <= ~bld_start_side;
      end
    end
  end

  // Dense packing without a carry register. The slots of a message go to
  // consecutive slot positions of consecutive entries, so a group is rotated
  // by the slot position and each slot RAM takes its slot either into the
  // open entry (at or above the position) or into the entry behind it (below
  // it). The header is slot 0 of the first entry and has RAMs of its own,
  // written when the message starts.
  assign emt_total = {2'd0, emt_pos_s1} + {1'b0, emt_cnt_s1};
  assign emt_write = emt_valid_s1 & ~bld_flush;

  always @(*) begin
    for (slot = 0; slot < 4; slot = slot + 1) begin
      emt_rot[128*slot+:128] = {128{1'b0}};
      for (group_slot = 0; group_slot < 4; group_slot = group_slot + 1) begin
        if (slot[1:0] - emt_pos_s1 == group_slot[1:0]) begin
          emt_rot[128*slot+:128] = emt_side_s1 ? side_rd_data[128*group_slot+:128] :
              data_rd_data[128*group_slot+:128];
        end
      end
      emt_open_mask[slot] = emt_write & (slot[3:0] >= {2'd0, emt_pos_s1}) &
          (slot[3:0] < emt_total);
      emt_spill_mask[slot] = emt_write & (slot[3:0] + 4'd4 < emt_total);
    end
  end

  assign emt_full_beat = (emt_total >= 4'd4);
  assign emt_push0 = emt_write & (emt_full_beat | emt_end_s1);
  assign emt_push1 = emt_push0 & emt_end_s1 & (emt_total > 4'd4);

  // The next message's header is the one slot before its first group, and
  // the open entry holds it until the first push
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      emt_pos_s1        <= 2'd0;
      emt_open_first_s1 <= 1'b0;
    end else if (bld_flush) begin
      emt_pos_s1        <= 2'd0;
      emt_open_first_s1 <= 1'b0;
    end else if (bld_start_msg) begin
      emt_pos_s1        <= 2'd1;
      emt_open_first_s1 <= 1'b1;
    end else if (emt_valid_s1) begin
      emt_pos_s1 <= emt_end_s1 ? 2'd0 : emt_total[1:0];
      if (emt_push0) begin
        emt_open_first_s1 <= 1'b0;
      end
    end
  end

  // Beat queue. The data is kept twice, once read for the head and once for
  // the entry behind it, so out and next need no select between banks. The
  // next copy only serves first beats and has no slot 0 RAM. The narrow
  // fields are in flops and reset, so that cnt, last and len are known while
  // valid is low.
  assign q_wr_ptr1 = q_wr_ptr[2:0] + 3'd1;
  assign q_rd_ptr1 = q_rd_ptr[2:0] + 3'd1;
  assign q_count = q_wr_ptr - q_rd_ptr;
  assign q_head = q_rd_ptr[2:0];
  assign q_head1 = q_rd_ptr1;
  assign q_head2 = q_rd_ptr[2:0] + 3'd2;
  assign q_pushes = {1'b0, emt_push0} + {1'b0, emt_push1};
  assign q_pop0 = out_valid & out_ready;
  assign q_pop1 = q_pop0 & next_valid & next_ready;
  assign q_pops = {1'b0, q_pop0} + {1'b0, q_pop1};

  // Every RAM is read in every cycle, for the head and the entry behind it
  // after this cycle's pops, so their data is on the outputs in the next
  // cycle. A message that starts takes the entry after the beats pushed in
  // this cycle.
  assign q_rd_next = q_rd_ptr[2:0] + {1'b0, q_pops};
  assign q_rd_next1 = q_rd_next + 3'd1;
  assign q_hdr_addr = q_wr_ptr[2:0] + {1'b0, q_pushes};

  cd_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (128),
      .ADDR_W(3),
      .MACRO (1)
  ) u_out_hdr (
      .clk    (lclk),
      .wr_en  (bld_start_msg),
      .wr_addr(q_hdr_addr),
      .wr_data(msg_hdr),
      .rd_en  (1'b1),
      .rd_addr(q_rd_next),
      .rd_data(q_out_hdr)
  );

  cd_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (128),
      .ADDR_W(3),
      .MACRO (1)
  ) u_next_hdr (
      .clk    (lclk),
      .wr_en  (bld_start_msg),
      .wr_addr(q_hdr_addr),
      .wr_data(msg_hdr),
      .rd_en  (1'b1),
      .rd_addr(q_rd_next1),
      .rd_data(q_next_hdr)
  );

  generate
    for (copy_slot = 0; copy_slot < 4; copy_slot = copy_slot + 1) begin : g_slot
      wire [2:0] slot_wr_addr;

      assign slot_wr_addr = emt_open_mask[copy_slot] ? q_wr_ptr[2:0] : q_wr_ptr1;

      cd_ram_1r1w #(
          .DEPTH (DEPTH),
          .WIDTH (128),
          .ADDR_W(3),
          .MACRO (1)
      ) u_out (
          .clk    (lclk),
          .wr_en  (emt_open_mask[copy_slot] | emt_spill_mask[copy_slot]),
          .wr_addr(slot_wr_addr),
          .wr_data(emt_rot[128*copy_slot+:128]),
          .rd_en  (1'b1),
          .rd_addr(q_rd_next),
          .rd_data(q_out_slots[128*copy_slot+:128])
      );

      if (copy_slot != 0) begin : g_next
        cd_ram_1r1w #(
            .DEPTH (DEPTH),
            .WIDTH (128),
            .ADDR_W(3),
            .MACRO (1)
        ) u_next (
            .clk    (lclk),
            .wr_en  (emt_open_mask[copy_slot] | emt_spill_mask[copy_slot]),
            .wr_addr(slot_wr_addr),
            .wr_data(emt_rot[128*copy_slot+:128]),
            .rd_en  (1'b1),
            .rd_addr(q_rd_next1),
            .rd_data(q_next_slots[128*copy_slot+:128])
        );
      end
    end
  endgenerate

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        q_cnt[entry]   <= 3'd0;
        q_last[entry]  <= 1'b0;
        q_first[entry] <= 1'b0;
        q_dense[entry] <= 1'b0;
        q_len[entry]   <= 7'd0;
      end
    end else begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (emt_push0 && (q_wr_ptr[2:0] == entry[2:0])) begin
          q_cnt[entry]   <= emt_full_beat ? 3'd4 : emt_total[2:0];
          q_last[entry]  <= emt_end_s1 & ~emt_push1;
          q_first[entry] <= emt_open_first_s1;
          q_dense[entry] <= emt_dense_s1;
          q_len[entry]   <= emt_len_s1;
        end else if (emt_push1 && (q_wr_ptr1 == entry[2:0])) begin
          q_cnt[entry]   <= emt_total[2:0] - 3'd4;
          q_last[entry]  <= 1'b1;
          q_first[entry] <= 1'b0;
          q_dense[entry] <= 1'b0;
            q_len[entry]   <= emt_len_s1;
        end
      end
    end
  end

  // Entries written before the last cycle are readable, and those below the
  // delayed write pointer have their data on the RAM outputs now
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      q_wr_ptr   <= 4'd0;
      q_wr_ptr_d <= 4'd0;
      q_rd_ptr   <= 4'd0;
    end else if (bld_flush) begin
      q_wr_ptr   <= 4'd0;
      q_wr_ptr_d <= 4'd0;
      q_rd_ptr   <= 4'd0;
    end else begin
      q_wr_ptr   <= q_wr_ptr + {2'd0, q_pushes};
      q_wr_ptr_d <= q_wr_ptr;
      q_rd_ptr   <= q_rd_ptr + {2'd0, q_pops};
    end
  end

  assign q_avail = q_wr_ptr_d - q_rd_ptr;

  // A first beat is offered only once the beat behind it is readable. A side
  // tail that completes no beat (five or six side slots) or an issue stall
  // leaves a cycle without a push, and the beats ahead of a new message can
  // drain two a cycle at message boundaries, so valid would otherwise drop
  // inside the message. One such cycle is covered by that one beat.
  // A message without side slots may go a cycle earlier, once the beat
  // behind is written and the one after it is written or in the emission
  // stage. With at most one beat ahead of it the queue is then too short for
  // an issue stall, and every later group pushes a beat.
  assign q_out_follow = q_dense[q_head] & (q_count > 4'd1) &
      (q_last[q_head1] | (q_count > 4'd2) | emt_valid_s1);
  assign q_next_follow = q_dense[q_head1] & (q_count > 4'd2) &
      (q_last[q_head2] | (q_count > 4'd3) | emt_valid_s1);

  assign out_valid = ~bld_flush & (q_avail != 4'd0) &
      (~q_first[q_head] | q_last[q_head] | (q_avail > 4'd1) | q_out_follow);
  assign out_data = {q_out_slots[511:128], q_first[q_head] ? q_out_hdr : q_out_slots[127:0]};
  assign out_cnt = q_cnt[q_head];
  assign out_last = q_last[q_head];
  assign out_len = q_len[q_head];

  assign next_valid = out_valid & q_last[q_head] & (q_avail > 4'd1) &
      (q_last[q_head1] | (q_avail > 4'd2) | q_next_follow);
  assign next_data = {q_next_slots, q_next_hdr};
  assign next_cnt = q_cnt[q_head1];
  assign next_last = q_last[q_head1];
  assign next_len = q_len[q_head1];

  // Few beats left ahead of a new message, for a stager that waits to fill
  // a header
  assign bld_low = ({q_count[3:0]} + {3'd0, emt_valid_s1}) <= LOW_BEATS[3:0];

  assign bld_busy = bld_active | emt_valid_s1 | (q_count != 4'd0);

endmodule
