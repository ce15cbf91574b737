// Message reader of one class. Slots come in as a row with a start lane and
// count, from the receive SRAM or the staging row, and are written into a
// ring of eight slots at the write pointer. Each output beat takes the slots
// it needs from the ring, new slots included: the header alone, then side
// slots up to four a beat, then one 512-bit data beat of four slots. With
// HDR_BESIDE the header leaves on its own output together with the first data
// beat, so a message of n data beats takes n beats on the port.

module cd_upk_rdr #(
    parameter integer SINGLE     = 0,
    parameter integer HDR_BESIDE = 0
) (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         rdr_init,
    input  wire [  2:0] rdr_in_cnt,
    input  wire [  1:0] rdr_in_skip,
    input  wire [511:0] rdr_in_data,
    output wire [  3:0] rdr_occ,
    output wire [  2:0] rdr_need,
    output wire         rdr_free,
    output wire         rdr_busy,
    output reg          rdr_out_valid,
    output wire [511:0] rdr_out_data,
    output reg  [  2:0] rdr_out_cnt,
    output wire [127:0] rdr_out_hdr,
    output reg          rdr_out_first,
    output reg          rdr_out_last,
    input  wire         rdr_out_ready
);

  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"
  `include "cd_upk_defs.vh"

  localparam integer SLOTS = CD_SLOTS_PER_BEAT;
  localparam integer RING = UPK_RDR_SLOTS;
  localparam integer PTR_W = 3;
  localparam integer OCC_W = UPK_RDR_OCC_W;

  // A class of one-slot messages needs output lane 0 only
  localparam integer OUT_LANES = (SINGLE != 0) ? 1 : SLOTS;

  // Message phases
  localparam [1:0] PH_HDR = 2'd0;
  localparam [1:0] PH_SIDE = 2'd1;
  localparam [1:0] PH_DATA = 2'd2;

  integer                      k;
  integer                      e;

  reg     [RING*CD_SLOT_W-1:0] rdr_ring_q;
  reg     [         PTR_W-1:0] rdr_rd_ptr_q;
  reg     [         OCC_W-1:0] rdr_occ_q;
  reg     [               1:0] rdr_phase_q;
  reg     [               3:0] rdr_side_q;
  reg     [               4:0] rdr_beats_q;

  wire    [         PTR_W-1:0] wr_ptr = rdr_rd_ptr_q + rdr_occ_q[PTR_W-1:0];
  wire    [         OCC_W-1:0] view_cnt = rdr_occ_q + {1'b0, rdr_in_cnt};

  // Ring entry e takes a new slot from lane (e + skip - write pointer) mod 4.
  // The selects are one-hot AND-OR terms, which map to fewer cells than
  // binary muxes in this library.
  wire    [               1:0] rot = rdr_in_skip - wr_ptr[1:0];
  reg     [          RING-1:0] in_en;
  reg     [         PTR_W-1:0] in_pos;
  reg     [    RING*SLOTS-1:0] ring_lane;
  reg     [RING*CD_SLOT_W-1:0] ring_next;

  always @(*) begin
    for (e = 0; e < RING; e = e + 1) begin
      in_pos = e[PTR_W-1:0] - wr_ptr;
      in_en[e] = ({1'b0, in_pos} < {1'b0, rdr_in_cnt});
      ring_next[e*CD_SLOT_W+:CD_SLOT_W] = {CD_SLOT_W{!in_en[e]}} &
          rdr_ring_q[e*CD_SLOT_W+:CD_SLOT_W];
      for (k = 0; k < SLOTS; k = k + 1) begin
        ring_lane[e*SLOTS+k] = in_en[e] && (e[1:0] + rot == k[1:0]);
        ring_next[e*CD_SLOT_W+:CD_SLOT_W] = ring_next[e*CD_SLOT_W+:CD_SLOT_W] |
            ({CD_SLOT_W{ring_lane[e*SLOTS+k]}} & rdr_in_data[k*CD_SLOT_W+:CD_SLOT_W]);
      end
    end
  end

  always @(posedge lclk) begin
    rdr_ring_q <= ring_next;
  end

  // Slot at the front, old or on its way in
  reg [CD_SLOT_W-1:0] front;

  always @(*) begin
    front = {CD_SLOT_W{1'b0}};
    for (e = 0; e < RING; e = e + 1) begin
      front = front | ({CD_SLOT_W{rdr_rd_ptr_q == e[PTR_W-1:0]}} & ring_next[e*CD_SLOT_W+:CD_SLOT_W]);
    end
  end

  // Header at the front
  wire       hdr_known_unused;
  wire [2:0] hdr_kind_unused;
  wire [3:0] hdr_side;
  wire [4:0] hdr_beats;
  wire [6:0] hdr_len_unused;
  wire [2:0] hdr_nrsp_unused;

  cd_upk_hdr u_hdr (
      .hdr_slot (front),
      .hdr_known(hdr_known_unused),
      .hdr_kind (hdr_kind_unused),
      .hdr_side (hdr_side),
      .hdr_beats(hdr_beats),
      .hdr_len  (hdr_len_unused),
      .hdr_nrsp (hdr_nrsp_unused)
  );

  // Slots the next beat needs. A header beside its first data beat needs
  // five, which the class only carries for messages without side slots.
  localparam [2:0] HDR_NEED = (HDR_BESIDE != 0) ? 3'd5 : 3'd1;
  localparam [4:0] HDR_BEAT = (HDR_BESIDE != 0) ? 5'd1 : 5'd0;

  wire       hdr_beside = (HDR_BESIDE != 0) && (rdr_phase_q == PH_HDR);
  reg  [2:0] need;

  always @(*) begin
    case (rdr_phase_q)
      PH_SIDE: need = (rdr_side_q > 4'd4) ? 3'd4 : rdr_side_q[2:0];
      PH_DATA: need = 3'd4;
      default: need = HDR_NEED;
    endcase
  end

  wire             can_load = ({1'b0, view_cnt} >= {2'b00, need});
  wire             load = can_load && (!rdr_out_valid || rdr_out_ready);
  wire [      2:0] take = load ? need : 3'd0;
  wire [OCC_W-1:0] occ_next = view_cnt - {1'b0, take};

  // Next phase and last flag
  reg  [      1:0] phase_next;
  reg  [      3:0] side_next;
  reg  [      4:0] beats_next;
  reg              last_next;

  always @(*) begin
    phase_next = rdr_phase_q;
    side_next  = rdr_side_q;
    beats_next = rdr_beats_q;
    last_next  = 1'b0;
    case (rdr_phase_q)
      PH_SIDE: begin
        side_next = rdr_side_q - {1'b0, need};
        if (side_next == 4'd0) begin
          phase_next = (rdr_beats_q == 5'd0) ? PH_HDR : PH_DATA;
          last_next  = (rdr_beats_q == 5'd0);
        end
      end
      PH_DATA: begin
        beats_next = rdr_beats_q - 5'd1;
        if (beats_next == 5'd0) begin
          phase_next = PH_HDR;
          last_next  = 1'b1;
        end
      end
      default: begin
        side_next  = hdr_side;
        beats_next = hdr_beats - HDR_BEAT;
        if (hdr_side != 4'd0) begin
          phase_next = PH_SIDE;
        end else if (beats_next != 5'd0) begin
          phase_next = PH_DATA;
        end else begin
          last_next = 1'b1;
        end
      end
    endcase
  end

  // Output beat, with the lanes past the count cleared, taken from the next
  // ring value, or the register's own value when it holds
  reg [OUT_LANES*CD_SLOT_W-1:0] rdr_out_q;
  reg [OUT_LANES*CD_SLOT_W-1:0] beat_next;
  reg                           lane_on;
  reg [              PTR_W-1:0] beat_pos;

  always @(*) begin
    for (k = 0; k < OUT_LANES; k = k + 1) begin
      lane_on = load && (k < need);
      beat_pos = rdr_rd_ptr_q + k[PTR_W-1:0] + {{(PTR_W - 1) {1'b0}}, hdr_beside};
      beat_next[k*CD_SLOT_W+:CD_SLOT_W] = {CD_SLOT_W{!load}} & rdr_out_q[k*CD_SLOT_W+:CD_SLOT_W];
      for (e = 0; e < RING; e = e + 1) begin
        beat_next[k*CD_SLOT_W+:CD_SLOT_W] = beat_next[k*CD_SLOT_W+:CD_SLOT_W] |
            ({CD_SLOT_W{lane_on && beat_pos == e[PTR_W-1:0]}} & ring_next[e*CD_SLOT_W+:CD_SLOT_W]);
      end
    end
  end

  always @(posedge lclk) begin
    rdr_out_q <= beat_next;
  end

  // Header beside the first data beat
  generate
    if (HDR_BESIDE != 0) begin : g_hdr
      reg [CD_SLOT_W-1:0] rdr_hdr_q;

      always @(posedge lclk) begin
        if (load && hdr_beside) begin
          rdr_hdr_q <= front;
        end
      end

      assign rdr_out_hdr = rdr_hdr_q;
    end else begin : g_no_hdr
      assign rdr_out_hdr = {CD_SLOT_W{1'b0}};
    end
  endgenerate

  generate
    if (OUT_LANES < SLOTS) begin : g_narrow
      assign rdr_out_data = {{(CD_BEAT_W - OUT_LANES * CD_SLOT_W) {1'b0}}, rdr_out_q};
    end else begin : g_full
      assign rdr_out_data = rdr_out_q;
    end
  endgenerate

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rdr_out_valid <= 1'b0;
      rdr_out_cnt   <= 3'd0;
      rdr_out_first <= 1'b0;
      rdr_out_last  <= 1'b0;
    end else if (rdr_init) begin
      rdr_out_valid <= 1'b0;
      rdr_out_cnt   <= 3'd0;
      rdr_out_first <= 1'b0;
      rdr_out_last  <= 1'b0;
    end else if (load) begin
      rdr_out_valid <= 1'b1;
      rdr_out_cnt   <= hdr_beside ? 3'd4 : need;
      rdr_out_first <= (rdr_phase_q == PH_HDR);
      rdr_out_last  <= last_next;
    end else if (rdr_out_ready) begin
      rdr_out_valid <= 1'b0;
    end
  end

  // Ring pointers and phase
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rdr_rd_ptr_q <= {PTR_W{1'b0}};
      rdr_occ_q    <= {OCC_W{1'b0}};
      rdr_phase_q  <= PH_HDR;
      rdr_side_q   <= 4'd0;
      rdr_beats_q  <= 5'd0;
    end else if (rdr_init) begin
      rdr_rd_ptr_q <= {PTR_W{1'b0}};
      rdr_occ_q    <= {OCC_W{1'b0}};
      rdr_phase_q  <= PH_HDR;
      rdr_side_q   <= 4'd0;
      rdr_beats_q  <= 5'd0;
    end else begin
      rdr_rd_ptr_q <= rdr_rd_ptr_q + take;
      rdr_occ_q    <= occ_next;
      if (load) begin
        rdr_phase_q <= phase_next;
        rdr_side_q  <= side_next;
        rdr_beats_q <= beats_next;
      end
    end
  end

  assign rdr_occ  = rdr_occ_q;
  assign rdr_need = need;
  assign rdr_free = !rdr_out_valid || rdr_out_ready;
  assign rdr_busy = rdr_out_valid || (rdr_occ_q != {OCC_W{1'b0}}) || (rdr_phase_q != PH_HDR);

endmodule
