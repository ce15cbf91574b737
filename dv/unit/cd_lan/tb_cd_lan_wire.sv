// One direction of the lane model: base delay, per-lane skew, reversal, a dead lane and idle lanes

module tb_cd_lan_wire #(
    parameter int BASE_DELAY = 3
) (
    input  logic         lclk,
    input  logic [575:0] tx_data,
    input  int           skew     [18],
    input  logic         reverse,
    input  int           dead_lane,
    input  logic         tx_idle,
    output logic [575:0] rx_data,
    output logic [ 17:0] rx_eidle
);

  localparam int DEPTH = BASE_DELAY + 5;

  logic [575:0] history[DEPTH];
  logic         idle_history[DEPTH];
  logic [ 63:0] noise = 64'h2545_F491_4F6C_DD1D;

  always_ff @(posedge lclk) begin
    history[0] <= tx_data;
    idle_history[0] <= tx_idle;
    for (int d = 1; d < DEPTH; d++) begin
      history[d] <= history[d-1];
      idle_history[d] <= idle_history[d-1];
    end
    noise <= noise * 64'd6364136223846793005 + 64'd1442695040888963407;
  end

  // Receive lane q carries transmit lane p
  always_comb begin
    for (int q = 0; q < 18; q++) begin
      int p;
      p = reverse ? 17 - q : q;
      if (p == dead_lane) begin
        rx_data[32*q+:32] = '0;
        rx_eidle[q] = 1'b1;
      end else if (idle_history[BASE_DELAY+skew[p]] === 1'b1) begin
        // A lane whose transmitter has left P0 shows electrical idle, and its
        // receive word is noise
        rx_data[32*q+:32] = noise[63:32] ^ (32'h9E37_79B9 * 32'(q + 1));
        rx_eidle[q] = 1'b1;
      end else begin
        rx_data[32*q+:32] = history[BASE_DELAY+skew[p]][32*p+:32];
        rx_eidle[q] = 1'b0;
      end
    end
  end

endmodule
