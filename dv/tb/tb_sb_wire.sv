// Sideband wire pair with an optional data-bit error injector

module tb_sb_wire (
    input  logic aclk,
    input  logic tx_clk,
    input  logic tx_data,
    output logic rx_clk,
    output logic rx_data
);

  import tb_pkg::*;

  `include "cd_msg_defs.vh"

  // One flipped bit in about `error_ppm` of rising sideband clock edges
  int error_ppm = 0;
  int unsigned bits_flipped = 0;

  logic flip = 1'b0;
  logic last_clk = 1'b0;

  // Frame decoder for +SB_TRACE
  string name = "sb";
  bit trace = 0;
  logic [63:0] frame = '0;
  int frame_bits = 0;
  int quiet_cycles = 0;
  int unsigned frames_seen = 0;

  initial trace = $test$plusargs("SB_TRACE");

  // Whole frames are lost while drop is set. The choice is made in the quiet time between
  // frames, so no frame arrives cut.
  bit drop = 0;
  bit dropping = 0;
  int low_cycles = 0;
  int unsigned frames_lost = 0;

  always @(posedge aclk) begin
    if (tx_clk) low_cycles <= 0;
    else if (low_cycles < 16) low_cycles <= low_cycles + 1;
    if (!tx_clk && low_cycles >= 12) dropping <= drop;
    if (tx_clk && low_cycles >= 12 && dropping) frames_lost++;
  end

  // Frame log at the transmitter's own clock edges: every whole frame, checked for bit 56 and the
  // CRC-8, and the opcode of the frame in progress once its sixth bit is in. A gap of more than
  // five bit times ends a partial frame.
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
  int unsigned bad_frames = 0;
  int unsigned cut_frames = 0;

  realtime last_rise = -1.0e9;
  realtime frame_start = 0.0;
  longint frame_start_cycle = 0;
  bit frame_lost = 0;
  int log_bits = 0;
  logic [63:0] log_frame = '0;
  logic [5:0] opcode_now = '0;
  int unsigned opcodes_seen = 0;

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

  always @(posedge tx_clk) begin
    if ($realtime - last_rise > 200.0) begin
      if (log_bits != 0) cut_frames++;
      log_bits = 0;
    end
    last_rise = $realtime;
    if (log_bits == 0) begin
      frame_start = $realtime;
      frame_start_cycle = longint'(lclk_cycle);
      frame_lost = dropping;
    end
    log_frame = {log_frame[62:0], tx_data};
    log_bits++;
    if (log_bits == 6) begin
      opcode_now = log_frame[5:0];
      opcodes_seen++;
    end
    if (log_bits == CD_SB_FRAME_W) begin
      sb_frame_t frame;
      frame.opcode = log_frame[63:58];
      frame.seq = log_frame[57];
      frame.payload = log_frame[55:8];
      frame.start_time = frame_start;
      frame.start_cycle = frame_start_cycle;
      frame.end_time = $realtime;
      frame.end_cycle = longint'(lclk_cycle);
      frame.lost = frame_lost;
      if (log_frame[56] !== 1'b0 || crc8(log_frame[63:8]) !== log_frame[7:0]) begin
        bad_frames++;
        tb_note($sformatf("%s malformed frame %h", name, log_frame));
      end
      frames.push_back(frame);
      log_bits = 0;
    end
  end

  // First frame with this opcode begun at or after a time, or -1
  function automatic int find(logic [5:0] opcode, realtime from_time);
    foreach (frames[i]) if (frames[i].opcode == opcode && frames[i].start_time >= from_time) return i;
    return -1;
  endfunction

  // Start of the first frame with this opcode that began at or after a time, or -1
  function automatic realtime first_frame(logic [5:0] opcode, realtime after);
    int index = find(opcode, after);
    return index < 0 ? -1.0 : frames[index].start_time;
  endfunction

  // Frames with this opcode and any payload bit of a mask set, begun in a span of time
  function automatic int count_frames(logic [5:0] opcode, logic [47:0] mask, realtime from_time,
                                      realtime to_time);
    int count = 0;
    foreach (frames[i])
      if (frames[i].opcode == opcode && (mask == '0 || (frames[i].payload & mask) != '0) &&
          frames[i].start_time >= from_time && frames[i].start_time < to_time)
        count++;
    return count;
  endfunction

  // First frame begun at or after a time, ACKs skipped if asked, or -1
  function automatic int first_from(realtime from_time, bit skip_ack);
    foreach (frames[i])
      if (frames[i].start_time >= from_time && !(skip_ack && frames[i].opcode == CD_SB_ACK))
        return i;
    return -1;
  endfunction

  function automatic bit training_frame(int index);
    return frames[index].opcode == CD_SB_TRAIN_REQ || frames[index].opcode == CD_SB_LANE_RESULT;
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

  // Training and LINK_DOWN frames begun at or after a time, one line each
  function automatic void print_training(realtime from_time);
    foreach (frames[i])
      if (frames[i].start_time >= from_time &&
          (training_frame(i) || frames[i].opcode == CD_SB_LINK_DOWN))
        $display("SBMON %s %s", name, describe(i));
  endfunction

  // A frame whose first six bits have gone out is already committed to its opcode
  function automatic bit sending(logic [5:0] opcode, int bits = 6);
    return log_bits >= bits && log_bits >= 6 && opcode_now == opcode;
  endfunction

  assign rx_clk  = tx_clk & !dropping;
  assign rx_data = (tx_data ^ (flip & tx_clk)) & !dropping;

  // The flip is chosen while the clock is low and shows only while it is high
  always @(posedge aclk) begin
    last_clk <= tx_clk;
    if (!tx_clk && last_clk) begin
      flip <= error_ppm > 0 && ($urandom % 1000000) < error_ppm;
    end
    if (tx_clk && !last_clk && flip) bits_flipped++;

    if (tx_clk && !last_clk) begin
      frame = {frame[62:0], tx_data};
      frame_bits++;
      quiet_cycles = 0;
      if (frame_bits == 64) begin
        frames_seen++;
        if (trace)
          tb_note($sformatf(
                          "%s frame op %h seq %0d payload %h crc %h",
                          name,
                          frame[63:58],
                          frame[57],
                          frame[55:8],
                          frame[7:0]
                          ));
        frame_bits = 0;
      end
    end else if (!tx_clk) begin
      quiet_cycles++;
      if (quiet_cycles > 32) frame_bits = 0;
    end
  end

endmodule
