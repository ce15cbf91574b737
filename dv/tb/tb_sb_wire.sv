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

  assign rx_clk  = tx_clk;
  assign rx_data = tx_data ^ (flip & tx_clk);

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
