// Message builder and emission stage behind cd_seg_stage. A message is read
// from the staging RAMs one group a cycle (a side row or a data beat), and the
// emission stage packs header, side slots and data densely into beats of four
// slots, carrying up to three slots from one group into the next. The beats
// wait in an eight-entry queue that the packer can pop twice in one cycle, so
// the last beat of one message and the first beat of the next go together.

module cd_msg_build #(
    parameter integer SIDE = 1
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
  reg             emt_first_s1;
  reg             emt_side_s1;
  reg     [  2:0] emt_cnt_s1;
  reg             emt_end_s1;
  reg     [127:0] emt_hdr_s1;
  reg     [  6:0] emt_len_s1;
  reg     [383:0] emt_carry_s1;
  reg     [  1:0] emt_carry_cnt_s1;
  reg             emt_carry_first_s1;
  wire    [511:0] emt_group;
  wire    [383:0] emt_held;
  wire    [  1:0] emt_held_cnt;
  wire    [  3:0] emt_total;
  reg     [383:0] emt_held_mask;
  reg     [895:0] emt_pack;
  wire            emt_push0;
  wire            emt_push1;
  wire            emt_full_beat;

  // Beat queue
  reg     [511:0] q_data             [0:DEPTH-1];
  reg     [  2:0] q_cnt              [0:DEPTH-1];
  reg             q_last             [0:DEPTH-1];
  reg             q_first            [0:DEPTH-1];
  reg     [  6:0] q_len              [0:DEPTH-1];
  reg     [  2:0] q_wr_ptr;
  reg     [  2:0] q_rd_ptr;
  reg     [  3:0] q_count;
  wire    [  2:0] q_wr_ptr1;
  wire    [  2:0] q_rd_ptr1;
  wire            q_pop0;
  wire            q_pop1;
  wire    [  1:0] q_pushes;
  wire    [  1:0] q_pops;
  integer         entry;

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
      emt_first_s1 <= 1'b0;
      emt_side_s1  <= 1'b0;
      emt_cnt_s1   <= 3'd0;
      emt_end_s1   <= 1'b0;
      emt_hdr_s1   <= 128'd0;
      emt_len_s1   <= 7'd0;
    end else begin
      emt_valid_s1 <= (bld_side_issue | bld_data_issue) & ~bld_flush;
      emt_first_s1 <= bld_start_msg;
      emt_side_s1  <= bld_side_issue;
      emt_cnt_s1   <= bld_group_cnt;
      emt_end_s1   <= bld_group_last;
      if (bld_start_msg) begin
        emt_hdr_s1 <= msg_hdr;
        emt_len_s1 <= msg_len;
      end
    end
  end

  // Dense packing. The header counts as one held slot at the first group, so
  // slot i of the packed run is held slot i below the held count and group
  // slot i minus that count above it.
  assign emt_group = emt_side_s1 ? side_rd_data : data_rd_data;
  assign emt_held = emt_first_s1 ? {256'd0, emt_hdr_s1} : emt_carry_s1;
  assign emt_held_cnt = emt_first_s1 ? 2'd1 : emt_carry_cnt_s1;
  assign emt_total = {2'd0, emt_held_cnt} + {1'b0, emt_cnt_s1};

  always @(*) begin
    case (emt_held_cnt)
      2'd0: emt_held_mask = 384'd0;
      2'd1: emt_held_mask = {256'd0, {128{1'b1}}};
      2'd2: emt_held_mask = {128'd0, {256{1'b1}}};
      default: emt_held_mask = {384{1'b1}};
    endcase
    emt_pack = ({384'd0, emt_group} << {emt_held_cnt, 7'd0}) | {512'd0, emt_held & emt_held_mask};
  end

  assign emt_full_beat = (emt_total >= 4'd4);
  assign emt_push0 = emt_valid_s1 & ~bld_flush & (emt_full_beat | emt_end_s1);
  assign emt_push1 = emt_push0 & emt_end_s1 & (emt_total > 4'd4);

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      emt_carry_cnt_s1   <= 2'd0;
      emt_carry_first_s1 <= 1'b0;
    end else if (bld_flush) begin
      emt_carry_cnt_s1   <= 2'd0;
      emt_carry_first_s1 <= 1'b0;
    end else if (emt_valid_s1) begin
      if (emt_end_s1) begin
        emt_carry_cnt_s1   <= 2'd0;
        emt_carry_first_s1 <= 1'b0;
      end else if (emt_full_beat) begin
        emt_carry_cnt_s1   <= emt_total[1:0];
        emt_carry_first_s1 <= 1'b0;
      end else begin
        emt_carry_cnt_s1   <= emt_total[1:0];
        emt_carry_first_s1 <= emt_first_s1 | emt_carry_first_s1;
      end
    end
  end

  always @(posedge lclk) begin
    if (emt_valid_s1) begin
      emt_carry_s1 <= emt_full_beat ? emt_pack[895:512] : emt_pack[383:0];
    end
  end

  // Beat queue with two write and two read ports. The narrow fields are reset
  // so that cnt, last and len are known while valid is low.
  assign q_wr_ptr1 = q_wr_ptr + 3'd1;
  assign q_rd_ptr1 = q_rd_ptr + 3'd1;
  assign q_pushes = {1'b0, emt_push0} + {1'b0, emt_push1};
  assign q_pop0 = out_valid & out_ready;
  assign q_pop1 = q_pop0 & next_valid & next_ready;
  assign q_pops = {1'b0, q_pop0} + {1'b0, q_pop1};

  always @(posedge lclk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (emt_push0 && (q_wr_ptr == entry[2:0])) begin
        q_data[entry] <= emt_pack[511:0];
      end else if (emt_push1 && (q_wr_ptr1 == entry[2:0])) begin
        q_data[entry] <= {128'd0, emt_pack[895:512]};
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        q_cnt[entry]   <= 3'd0;
        q_last[entry]  <= 1'b0;
        q_first[entry] <= 1'b0;
        q_len[entry]   <= 7'd0;
      end
    end else begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (emt_push0 && (q_wr_ptr == entry[2:0])) begin
          q_cnt[entry]   <= emt_full_beat ? 3'd4 : emt_total[2:0];
          q_last[entry]  <= emt_end_s1 & ~emt_push1;
          q_first[entry] <= emt_first_s1 | emt_carry_first_s1;
          q_len[entry]   <= emt_len_s1;
        end else if (emt_push1 && (q_wr_ptr1 == entry[2:0])) begin
          q_cnt[entry]   <= emt_total[2:0] - 3'd4;
          q_last[entry]  <= 1'b1;
          q_first[entry] <= 1'b0;
          q_len[entry]   <= emt_len_s1;
        end
      end
    end
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      q_wr_ptr <= 3'd0;
      q_rd_ptr <= 3'd0;
      q_count  <= 4'd0;
    end else if (bld_flush) begin
      q_wr_ptr <= 3'd0;
      q_rd_ptr <= 3'd0;
      q_count  <= 4'd0;
    end else begin
      q_wr_ptr <= q_wr_ptr + {1'b0, q_pushes};
      q_rd_ptr <= q_rd_ptr + {1'b0, q_pops};
      q_count  <= q_count + {2'd0, q_pushes} - {2'd0, q_pops};
    end
  end

  // A first beat is offered only once the beat behind it is queued, because
  // a side row that completes no beat leaves one cycle without a push and the
  // packer must never see valid drop inside a message
  assign out_valid = ~bld_flush & (q_count != 4'd0) &
      (~q_first[q_rd_ptr] | q_last[q_rd_ptr] | (q_count > 4'd1));
  assign out_data = q_data[q_rd_ptr];
  assign out_cnt = q_cnt[q_rd_ptr];
  assign out_last = q_last[q_rd_ptr];
  assign out_len = q_len[q_rd_ptr];

  assign next_valid = out_valid & q_last[q_rd_ptr] & (q_count > 4'd1) &
      (q_last[q_rd_ptr1] | (q_count > 4'd2));
  assign next_data = q_data[q_rd_ptr1];
  assign next_cnt = q_cnt[q_rd_ptr1];
  assign next_last = q_last[q_rd_ptr1];
  assign next_len = q_len[q_rd_ptr1];

  // Nothing queued beyond one beat, for a builder that waits to fill a header
  assign bld_low = ({q_count[3:0]} + {3'd0, emt_valid_s1}) < 4'd2;

  assign bld_busy = bld_active | emt_valid_s1 | (q_count != 4'd0) | (emt_carry_cnt_s1 != 2'd0);

endmodule
