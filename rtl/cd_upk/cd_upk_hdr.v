// Message header decode: kind, side slots, data beats and length in slots

module cd_upk_hdr (
    input  wire [127:0] hdr_slot,
    output reg          hdr_known,
    output reg  [  2:0] hdr_kind,
    output reg  [  3:0] hdr_side,
    output reg  [  4:0] hdr_beats,
    output wire [  6:0] hdr_len,
    output wire [  2:0] hdr_nrsp
);

  `include "cd_flit_defs.vh"
  `include "cd_msg_defs.vh"
  `include "cd_upk_defs.vh"

  wire [7:0] hdr_op = hdr_slot[7:0];

  // Segment beat counts, stored as beats minus one
  wire [4:0] aw_beats = {1'b0, hdr_slot[CD_AW_BEATS_LSB+:4]} + 5'd1;
  wire [4:0] wc_beats = {1'b0, hdr_slot[CD_WC_BEATS_LSB+:4]} + 5'd1;
  wire [4:0] st_beats = {1'b0, hdr_slot[CD_ST_BEATS_LSB+:4]} + 5'd1;

  // Side slots hold two strobe masks each
  wire [3:0] aw_side = hdr_slot[CD_AW_SIDE_BIT] ? aw_beats[4:1] + {3'd0, aw_beats[0]} : 4'd0;
  wire [3:0] wc_side = hdr_slot[CD_WC_SIDE_BIT] ? wc_beats[4:1] + {3'd0, wc_beats[0]} : 4'd0;
  wire [3:0] st_side = hdr_slot[CD_ST_SIDE_BIT] ? st_beats[4:1] + {3'd0, st_beats[0]} : 4'd0;

  // R beats summed over the packed segments
  reg  [6:0] r_beats;
  integer    seg;

  always @(*) begin
    r_beats = 7'd0;
    for (seg = 0; seg < CD_R_SEGS_MAX; seg = seg + 1) begin
      if (seg <= hdr_slot[CD_R_NSEG_LSB+:2]) begin
        r_beats = r_beats + {3'd0, hdr_slot[CD_R_SEG_LSB+seg*CD_R_SEG_W+CD_RSEG_BEATS_LSB+:4]} + 7'd1;
      end
    end
  end

  always @(*) begin
    hdr_known = 1'b1;
    hdr_kind  = UPK_KIND_NONE;
    hdr_side  = 4'd0;
    hdr_beats = 5'd0;
    case (hdr_op)
      CD_OP_AR: hdr_kind = CD_CLASS_RD;
      CD_OP_AW: begin
        hdr_kind  = CD_CLASS_WR;
        hdr_side  = aw_side;
        hdr_beats = aw_beats;
      end
      CD_OP_WC: begin
        hdr_kind  = CD_CLASS_WR;
        hdr_side  = wc_side;
        hdr_beats = wc_beats;
      end
      CD_OP_R: begin
        hdr_kind  = CD_CLASS_RSP;
        hdr_beats = r_beats[4:0];
        hdr_known = (r_beats <= CD_R_BEATS_MAX[6:0]);
      end
      CD_OP_B:  hdr_kind = UPK_KIND_B;
      CD_OP_ST: begin
        hdr_kind  = CD_CLASS_ST;
        hdr_side  = st_side;
        hdr_beats = st_beats;
      end
      CD_OP_RAW: begin
        hdr_kind  = CD_CLASS_RAW;
        hdr_beats = UPK_RAW_BEATS;
      end
      CD_OP_LM: hdr_kind = UPK_KIND_LM;
      default:  hdr_known = 1'b0;
    endcase
  end

  assign hdr_len  = 7'd1 + {3'd0, hdr_side} + {hdr_beats, 2'b00};
  assign hdr_nrsp = {1'b0, hdr_slot[CD_B_NRSP_LSB+:2]} + 3'd1;

endmodule
