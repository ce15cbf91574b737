// Sideband wire pair with an optional data-bit error injector

module tb_sb_wire (
    input  logic aclk,
    input  logic tx_clk,
    input  logic tx_data,
    output logic rx_clk,
    output logic rx_data
);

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
  int unsigned frames = 0;

  initial trace = $test$plusargs("SB_TRACE");

  // Frame log at the transmitter's own clock edges: opcode and time of the first rising edge of
  // every frame, and the opcode of the frame in progress once its sixth bit is in
  realtime last_rise = -1.0e9;
  realtime frame_start = 0.0;
  int log_bits = 0;
  logic [63:0] log_frame = '0;
  logic [5:0] opcode_now = '0;
  int unsigned opcodes_seen = 0;
  logic [5:0] log_opcode[$];
  logic [47:0] log_payload[$];
  realtime log_start[$];

  always @(posedge tx_clk) begin
    if ($realtime - last_rise > 200.0) log_bits = 0;
    last_rise = $realtime;
    if (log_bits == 0) frame_start = $realtime;
    log_frame = {log_frame[62:0], tx_data};
    log_bits++;
    if (log_bits == 6) begin
      opcode_now = log_frame[5:0];
      opcodes_seen++;
    end
    if (log_bits == 64) begin
      log_opcode.push_back(log_frame[63:58]);
      log_payload.push_back(log_frame[55:8]);
      log_start.push_back(frame_start);
      log_bits = 0;
    end
  end

  // Start of the first frame with this opcode that began at or after a time, or -1
  function automatic realtime first_frame(logic [5:0] opcode, realtime after);
    foreach (log_opcode[i]) if (log_opcode[i] == opcode && log_start[i] >= after) return log_start[i];
    return -1.0;
  endfunction

  // Frames with this opcode and any payload bit of a mask set, begun in a span of time
  function automatic int count_frames(logic [5:0] opcode, logic [47:0] mask, realtime from_time,
                                      realtime to_time);
    int count = 0;
    foreach (log_opcode[i])
      if (log_opcode[i] == opcode && (mask == '0 || (log_payload[i] & mask) != '0) &&
          log_start[i] >= from_time && log_start[i] < to_time)
        count++;
    return count;
  endfunction

  // A frame whose first six bits have gone out is already committed to its opcode
  function automatic bit sending(logic [5:0] opcode, int bits = 6);
    return log_bits >= bits && log_bits >= 6 && opcode_now == opcode;
  endfunction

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
        frames++;
        if (trace)
          tb_pkg::tb_note($sformatf(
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
