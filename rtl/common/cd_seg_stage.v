// Segment staging for the write, read-response and stream sources. Beats go
// into a 64 x 512 staging RAM and are cut into segments at the last beat, at
// 16 beats, when the key changes or, for a source that keeps a quiet time,
// when that source reports one. A closed segment leaves as one descriptor.
// With SIDE set the byte masks of each open segment are gathered into its own
// pair of side rows, so the builder can send header, side slots and data back
// to back.

module cd_seg_stage #(
    parameter integer KEY_W  = 8,
    parameter integer SIDE   = 1,
    parameter integer DESC_W = KEY_W + 15
) (
    input  wire              lclk,
    input  wire              lrst_n,
    input  wire              stg_flush,
    input  wire              stg_quiet,
    output wire              stg_room,
    input  wire              stg_push,
    input  wire [     511:0] stg_data,
    input  wire [      63:0] stg_mask,
    input  wire              stg_last,
    input  wire [ KEY_W-1:0] stg_key,
    input  wire              stg_gap,
    output wire              stg_desc_valid,
    output wire [DESC_W-1:0] stg_desc_data,
    input  wire              stg_desc_ready,
    input  wire              stg_data_rd_en,
    input  wire [       5:0] stg_data_rd_addr,
    output wire [     511:0] stg_data_rd_data,
    input  wire              stg_side_rd_en,
    input  wire [       3:0] stg_side_rd_addr,
    output wire [     511:0] stg_side_rd_data,
    output wire              stg_busy
);

  localparam [6:0] STAGE_BEATS = 7'd64;

  // Ingest state
  reg  [       5:0] stg_wr_ptr;
  reg  [       6:0] stg_count;
  reg               seg_open;
  reg  [       5:0] seg_start;
  reg  [       3:0] seg_beat;
  reg               seg_allones;
  reg  [ KEY_W-1:0] seg_key;
  reg  [       2:0] seg_slot;
  reg  [       2:0] seg_slot_next;
  reg               seg_pend;
  reg  [DESC_W-1:0] seg_pend_desc;
  wire              seg_change;
  wire              seg_new;
  wire [       3:0] seg_beat_now;
  wire [       5:0] seg_start_now;
  wire [       2:0] seg_slot_now;
  wire              seg_allones_now;
  wire              seg_ends;
  wire              seg_timeout;
  wire [DESC_W-1:0] seg_old_desc;
  wire [DESC_W-1:0] seg_cur_desc;

  // Segment tracking
  assign seg_change = seg_open & ((seg_key != stg_key) | stg_gap);
  assign seg_new = ~seg_open | seg_change;
  assign seg_beat_now = seg_new ? 4'd0 : seg_beat;
  assign seg_start_now = seg_new ? stg_wr_ptr : seg_start;
  assign seg_slot_now = seg_new ? seg_slot_next : seg_slot;
  assign seg_allones_now = (seg_new | seg_allones) & (&stg_mask);
  assign seg_ends = stg_last | (seg_beat_now == 4'd15);

  // Descriptor from bit 0: start 5:0, beats-1 9:6, side 10, last 11, key from 12,
  // side slot on top
  assign seg_old_desc = {seg_slot, seg_key, 1'b0, ~seg_allones, seg_beat - 4'd1, seg_start};
  assign seg_cur_desc = {
    seg_slot_now, stg_key, stg_last, ~seg_allones_now, seg_beat_now, seg_start_now
  };

  assign stg_room = ~seg_pend & stg_desc_ready & (stg_count != STAGE_BEATS);

  // A segment closed by a key change or a gap leaves now and the new one, if
  // it also ends, waits a cycle as the pending descriptor
  assign stg_desc_valid = (stg_push & (seg_change | seg_ends)) |
      (~stg_flush & (seg_pend | seg_timeout));
  assign stg_desc_data = (stg_push & seg_change) ? seg_old_desc :
      (stg_push ? seg_cur_desc : (seg_pend ? seg_pend_desc : seg_old_desc));

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      stg_wr_ptr    <= 6'd0;
      seg_open      <= 1'b0;
      seg_start     <= 6'd0;
      seg_beat      <= 4'd0;
      seg_allones   <= 1'b1;
      seg_key       <= {KEY_W{1'b0}};
      seg_slot      <= 3'd0;
      seg_slot_next <= 3'd0;
      seg_pend      <= 1'b0;
      seg_pend_desc <= {DESC_W{1'b0}};
    end else if (stg_flush) begin
      stg_wr_ptr    <= 6'd0;
      seg_open      <= 1'b0;
      seg_beat      <= 4'd0;
      seg_slot_next <= 3'd0;
      seg_pend      <= 1'b0;
    end else if (stg_push) begin
      stg_wr_ptr <= stg_wr_ptr + 6'd1;
      if (seg_new) begin
        seg_slot_next <= seg_slot_next + 3'd1;
        seg_slot      <= seg_slot_next;
        seg_start     <= stg_wr_ptr;
        seg_key       <= stg_key;
      end
      seg_allones <= seg_allones_now;
      if (seg_ends) begin
        seg_open <= 1'b0;
        seg_beat <= 4'd0;
        if (seg_change) begin
          seg_pend      <= 1'b1;
          seg_pend_desc <= seg_cur_desc;
        end
      end else begin
        seg_open <= 1'b1;
        seg_beat <= seg_beat_now + 4'd1;
      end
    end else if (seg_pend) begin
      if (stg_desc_ready) begin
        seg_pend <= 1'b0;
      end
    end else if (seg_timeout && stg_desc_ready) begin
      seg_open <= 1'b0;
      seg_beat <= 4'd0;
    end
  end

  // Quiet time
  // The source keeps the quiet count, because only it sees beats that wait in
  // front of a full stage. A beat pushed with stg_gap set starts a new segment.
  assign seg_timeout = seg_open & ~stg_push & stg_quiet;

  // Staged beat count
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      stg_count <= 7'd0;
    end else if (stg_flush) begin
      stg_count <= 7'd0;
    end else if (stg_push && !stg_data_rd_en) begin
      stg_count <= stg_count + 7'd1;
    end else if (!stg_push && stg_data_rd_en) begin
      stg_count <= stg_count - 7'd1;
    end
  end

  cd_ram_1r1w #(
      .DEPTH (64),
      .WIDTH (512),
      .ADDR_W(6)
  ) u_data_ram (
      .clk    (lclk),
      .wr_en  (stg_push),
      .wr_addr(stg_wr_ptr),
      .wr_data(stg_data),
      .rd_en  (stg_data_rd_en),
      .rd_addr(stg_data_rd_addr),
      .rd_data(stg_data_rd_data)
  );

  // Side rows
  generate
    if (SIDE != 0) begin : g_side
      reg     [511:0] seg_side_acc;
      reg     [511:0] seg_side_row;
      integer         lane_index;

      always @(*) begin
        for (lane_index = 0; lane_index < 8; lane_index = lane_index + 1) begin
          if (lane_index[2:0] == seg_beat_now[2:0]) begin
            seg_side_row[64*lane_index+:64] = stg_mask;
          end else if (seg_beat_now[2:0] == 3'd0) begin
            seg_side_row[64*lane_index+:64] = 64'd0;
          end else begin
            seg_side_row[64*lane_index+:64] = seg_side_acc[64*lane_index+:64];
          end
        end
      end

      always @(posedge lclk or negedge lrst_n) begin
        if (!lrst_n) begin
          seg_side_acc <= 512'd0;
        end else if (stg_push && !stg_flush) begin
          seg_side_acc <= seg_side_row;
        end
      end

      cd_ram_1r1w #(
          .DEPTH (16),
          .WIDTH (512),
          .ADDR_W(4)
      ) u_side_ram (
          .clk    (lclk),
          .wr_en  (stg_push),
          .wr_addr({seg_slot_now, seg_beat_now[3]}),
          .wr_data(seg_side_row),
          .rd_en  (stg_side_rd_en),
          .rd_addr(stg_side_rd_addr),
          .rd_data(stg_side_rd_data)
      );
    end else begin : g_no_side
      wire side_unused;

      assign side_unused = ^{stg_side_rd_en, stg_side_rd_addr, seg_slot_now};
      assign stg_side_rd_data = 512'd0;
    end
  endgenerate

  assign stg_busy = seg_open | seg_pend | (stg_count != 7'd0);

endmodule
