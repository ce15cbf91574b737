// Message reader of one class. Slots come in from the receive SRAM or the
// staging row and queue behind up to eight buffered slots. Each output beat
// takes the slots it needs from the front of that queue: the header alone,
// then side slots up to four a beat, then one 512-bit data beat of four slots,
// so row positions are realigned to message positions here.

module cd_upk_rdr (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         rdr_init,
    input  wire [  2:0] rdr_in_cnt,
    input  wire [511:0] rdr_in_data,
    output wire [  3:0] rdr_occ,
    output wire         rdr_room,
    output wire         rdr_busy,
    output reg          rdr_out_valid,
    output reg  [511:0] rdr_out_data,
    output reg  [  2:0] rdr_out_cnt,
    output reg          rdr_out_first,
    output reg          rdr_out_last,
    input  wire         rdr_out_ready
);

  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"
  `include "cd_upk_defs.vh"

  localparam integer SLOTS = CD_SLOTS_PER_BEAT;
  localparam integer VIEW = UPK_RDR_SLOTS + SLOTS;
  localparam integer OCC_W = UPK_RDR_OCC_W;

  // Message phases
  localparam [1:0] PH_HDR = 2'd0;
  localparam [1:0] PH_SIDE = 2'd1;
  localparam [1:0] PH_DATA = 2'd2;

  integer                               k;
  integer                               j;

  reg     [UPK_RDR_SLOTS*CD_SLOT_W-1:0] rdr_buf_q;
  reg     [                  OCC_W-1:0] rdr_occ_q;
  reg     [                        1:0] rdr_phase_q;
  reg     [                        3:0] rdr_side_q;
  reg     [                        4:0] rdr_beats_q;

  // Buffered slots followed by the incoming ones
  reg     [         VIEW*CD_SLOT_W-1:0] view;
  wire    [                  OCC_W-1:0] view_cnt = rdr_occ_q + {1'b0, rdr_in_cnt};

  wire    [                       31:0] occ_ext = {{(32 - OCC_W) {1'b0}}, rdr_occ_q};

  always @(*) begin
    view = {VIEW * CD_SLOT_W{1'b0}};
    for (k = 0; k < VIEW; k = k + 1) begin
      if (k < UPK_RDR_SLOTS && k < rdr_occ_q) begin
        view[k*CD_SLOT_W+:CD_SLOT_W] = rdr_buf_q[k*CD_SLOT_W+:CD_SLOT_W];
      end
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (k == occ_ext + j) begin
          view[k*CD_SLOT_W+:CD_SLOT_W] = rdr_in_data[j*CD_SLOT_W+:CD_SLOT_W];
        end
      end
    end
  end

  // Header at the front of the view
  wire       hdr_known_unused;
  wire [2:0] hdr_kind_unused;
  wire [3:0] hdr_side;
  wire [4:0] hdr_beats;
  wire [6:0] hdr_len_unused;
  wire [2:0] hdr_nrsp_unused;

  cd_upk_hdr u_hdr (
      .hdr_slot (view[CD_SLOT_W-1:0]),
      .hdr_known(hdr_known_unused),
      .hdr_kind (hdr_kind_unused),
      .hdr_side (hdr_side),
      .hdr_beats(hdr_beats),
      .hdr_len  (hdr_len_unused),
      .hdr_nrsp (hdr_nrsp_unused)
  );

  // Slots the next beat needs
  reg [2:0] need;

  always @(*) begin
    case (rdr_phase_q)
      PH_SIDE: need = (rdr_side_q > 4'd4) ? 3'd4 : rdr_side_q[2:0];
      PH_DATA: need = 3'd4;
      default: need = 3'd1;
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
        beats_next = hdr_beats;
        if (hdr_side != 4'd0) begin
          phase_next = PH_SIDE;
        end else if (hdr_beats != 5'd0) begin
          phase_next = PH_DATA;
        end else begin
          last_next = 1'b1;
        end
      end
    endcase
  end

  // Output beat
  reg [CD_BEAT_W-1:0] beat_data;

  always @(*) begin
    beat_data = {CD_BEAT_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (k < need) begin
        beat_data[k*CD_SLOT_W+:CD_SLOT_W] = view[k*CD_SLOT_W+:CD_SLOT_W];
      end
    end
  end

  always @(posedge lclk) begin
    if (load) begin
      rdr_out_data <= beat_data;
    end
  end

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
      rdr_out_cnt   <= need;
      rdr_out_first <= (rdr_phase_q == PH_HDR);
      rdr_out_last  <= last_next;
    end else if (rdr_out_ready) begin
      rdr_out_valid <= 1'b0;
    end
  end

  // Slot buffer and phase
  reg [UPK_RDR_SLOTS*CD_SLOT_W-1:0] buf_next;
  wire [31:0] take_ext = {29'd0, take};

  always @(*) begin
    buf_next = {UPK_RDR_SLOTS * CD_SLOT_W{1'b0}};
    for (k = 0; k < UPK_RDR_SLOTS; k = k + 1) begin
      for (j = 0; j <= SLOTS; j = j + 1) begin
        if (j == take_ext) begin
          buf_next[k*CD_SLOT_W+:CD_SLOT_W] = view[(k+j)*CD_SLOT_W+:CD_SLOT_W];
        end
      end
    end
  end

  always @(posedge lclk) begin
    rdr_buf_q <= buf_next;
  end

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rdr_occ_q   <= {OCC_W{1'b0}};
      rdr_phase_q <= PH_HDR;
      rdr_side_q  <= 4'd0;
      rdr_beats_q <= 5'd0;
    end else if (rdr_init) begin
      rdr_occ_q   <= {OCC_W{1'b0}};
      rdr_phase_q <= PH_HDR;
      rdr_side_q  <= 4'd0;
      rdr_beats_q <= 5'd0;
    end else begin
      rdr_occ_q <= occ_next;
      if (load) begin
        rdr_phase_q <= phase_next;
        rdr_side_q  <= side_next;
        rdr_beats_q <= beats_next;
      end
    end
  end

  // A row read now lands next cycle, so leave room for four slots
  assign rdr_occ  = rdr_occ_q;
  assign rdr_room = (occ_next <= SLOTS[OCC_W-1:0]);
  assign rdr_busy = rdr_out_valid || (rdr_occ_q != {OCC_W{1'b0}}) || (rdr_phase_q != PH_HDR);

endmodule
