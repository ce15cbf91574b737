// Sideband frame decoder for one transmit wire pair, logging every frame a die sends

module tb_sb_mon (
    input logic sb_clk,
    input logic sb_data,
    input logic lost
);

  import tb_pkg::*;

  `include "cd_msg_defs.vh"

  localparam realtime BIT_NS = 40.0;

  string name = "sideband";

  typedef struct {
    logic [5:0]  opcode;
    bit          seq;
    logic [47:0] payload;
    realtime     start_time;
    longint      start_cycle;
    realtime     end_time;
    longint      end_cycle;
    bit          lost;
  } sb_frame_t;

  sb_frame_t frames[$];

  // Frames that break the format: a nonzero bit 56, a bad CRC-8 or a cut before 64 bits
  int unsigned bad_frames = 0;
  int unsigned cut_frames = 0;

  logic [63:0] shift = '0;
  int bits = 0;
  realtime last_rise = -1.0e9;
  realtime start_time = 0.0;
  longint start_cycle = 0;
  bit start_lost = 0;

  // CRC-8 over bits 63:8, x^8 + x^2 + x + 1, initial value 0, most significant bit first
  function automatic logic [7:0] crc8(logic [55:0] data);
    logic [7:0] crc = 8'h00;
    for (int i = 55; i >= 0; i--) begin
      bit feedback = crc[7] ^ data[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc ^= 8'h07;
    end
    return crc;
  endfunction

  // A gap of more than eight bit times ends a partial frame
  always @(posedge sb_clk) begin
    if ($realtime - last_rise > 8.0 * BIT_NS) begin
      if (bits != 0) cut_frames++;
      bits = 0;
    end
    last_rise = $realtime;
    if (bits == 0) begin
      start_time  = $realtime;
      start_cycle = longint'(lclk_cycle);
      start_lost  = lost;
    end
    shift = {shift[62:0], sb_data};
    bits++;
    if (bits == CD_SB_FRAME_W) begin
      sb_frame_t frame;
      frame.opcode = shift[63:58];
      frame.seq = shift[57];
      frame.payload = shift[55:8];
      frame.start_time = start_time;
      frame.start_cycle = start_cycle;
      frame.end_time = $realtime;
      frame.end_cycle = longint'(lclk_cycle);
      frame.lost = start_lost;
      if (shift[56] !== 1'b0 || crc8(shift[63:8]) !== shift[7:0]) begin
        bad_frames++;
        tb_note($sformatf("%s malformed frame %h", name, shift));
      end
      frames.push_back(frame);
      bits = 0;
    end
  end

  function automatic string opcode_name(logic [5:0] opcode);
    case (opcode)
      CD_SB_RESET: return "RESET";
      CD_SB_ACK: return "ACK";
      CD_SB_TRAIN_REQ: return "TRAIN_REQ";
      CD_SB_LANE_RESULT: return "LANE_RESULT";
      CD_SB_LINK_DOWN: return "LINK_DOWN";
      CD_SB_PWR_REQ: return "PWR_REQ";
      CD_SB_PWR_ACCEPT: return "PWR_ACCEPT";
      CD_SB_PWR_DENY: return "PWR_DENY";
      CD_SB_PWR_ABORT: return "PWR_ABORT";
      CD_SB_WAKE: return "WAKE";
      CD_SB_REG_RD: return "REG_RD";
      CD_SB_REG_WR: return "REG_WR";
      CD_SB_REG_RESP: return "REG_RESP";
      default: return $sformatf("opcode %02h", opcode);
    endcase
  endfunction

  function automatic bit training_frame(int index);
    return frames[index].opcode == CD_SB_TRAIN_REQ || frames[index].opcode == CD_SB_LANE_RESULT;
  endfunction

  function automatic string describe(int index);
    sb_frame_t frame = frames[index];
    string text = $sformatf("%s at cycle %0d", opcode_name(frame.opcode), frame.start_cycle);
    if (frame.opcode == CD_SB_TRAIN_REQ)
      text = {text, $sformatf(" (epoch %0d, link-layer reset %0d, retrain %0d, payload %h)",
                              frame.payload[15:8], frame.payload[0], frame.payload[4],
                              frame.payload[23:0])};
    else if (frame.opcode == CD_SB_LANE_RESULT)
      text = {text, $sformatf(" (payload %h)", frame.payload[23:0])};
    else if (frame.opcode == CD_SB_ACK)
      text = {text, $sformatf(" (for %s)", opcode_name(frame.payload[5:0]))};
    if (frame.lost) text = {text, " lost"};
    return text;
  endfunction

  // First frame with this opcode begun at or after a time, or -1
  function automatic int find(logic [5:0] opcode, realtime from_time);
    foreach (frames[i]) if (frames[i].opcode == opcode && frames[i].start_time >= from_time) return i;
    return -1;
  endfunction

  // First frame begun at or after a time, ACKs skipped if asked, or -1
  function automatic int first_from(realtime from_time, bit skip_ack);
    foreach (frames[i])
      if (frames[i].start_time >= from_time && !(skip_ack && frames[i].opcode == CD_SB_ACK))
        return i;
    return -1;
  endfunction

  // First training frame begun in a span of time, or -1; with `reset_only` only a TRAIN_REQ with
  // the link-layer-reset flag counts
  function automatic int first_training(realtime from_time, realtime to_time, bit reset_only);
    foreach (frames[i])
      if (frames[i].start_time >= from_time && frames[i].start_time < to_time &&
          training_frame(i) &&
          (!reset_only || (frames[i].opcode == CD_SB_TRAIN_REQ && frames[i].payload[0])))
        return i;
    return -1;
  endfunction

  function automatic int count_training(realtime from_time, realtime to_time);
    int count = 0;
    foreach (frames[i])
      if (frames[i].start_time >= from_time && frames[i].start_time < to_time && training_frame(i))
        count++;
    return count;
  endfunction

  // Training and LINK_DOWN frames begun at or after a time, one line each
  function automatic void print_training(realtime from_time);
    foreach (frames[i])
      if (frames[i].start_time >= from_time &&
          (training_frame(i) || frames[i].opcode == CD_SB_LINK_DOWN))
        $display("SBMON %s %s", name, describe(i));
  endfunction

endmodule
