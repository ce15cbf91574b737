// One direction of the lane model: base delay, per-lane skew, reversal and a dead lane

module tb_cd_lan_wire #(
    parameter int BASE_DELAY = 3
) (
    input  logic         lclk,
    input  logic [575:0] tx_data,
    input  int           skew     [18],
    input  logic         reverse,
    input  int           dead_lane,
    output logic [575:0] rx_data,
    output logic [ 17:0] rx_eidle
);

  localparam int DEPTH = BASE_DELAY + 5;

  logic [575:0] history[DEPTH];

  always_ff @(posedge lclk) begin
    history[0] <= tx_data;
    for (int d = 1; d < DEPTH; d++) history[d] <= history[d-1];
  end

  // Receive lane q carries transmit lane p
  always_comb begin
    for (int q = 0; q < 18; q++) begin
      int p;
      p = reverse ? 17 - q : q;
      if (p == dead_lane) begin
        rx_data[32*q+:32] = '0;
        rx_eidle[q] = 1'b1;
      end else begin
        rx_data[32*q+:32] = history[BASE_DELAY+skew[p]][32*p+:32];
        rx_eidle[q] = 1'b0;
      end
    end
  end

endmodule
