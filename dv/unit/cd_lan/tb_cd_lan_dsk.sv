// Deskew timing check on one receiver, from the MARKER words at its PHY port

module tb_cd_lan_dsk #(
    parameter int SETTLE = 8,
    parameter int CHECK  = 8
) (
    input  logic         lclk,
    input  logic         rst_n,
    input  logic [  2:0] rx_mode,
    input  logic [ 79:0] rx_map,
    input  logic [  1:0] rx_width,
    input  logic [575:0] phy_rx_data,
    input  logic         deskew_ok,
    output int           checks,
    output int           errors
);

  localparam logic [2:0] M_MARKER = 3'd3;
  localparam logic [2:0] M_DATA = 3'd4;

  // Every active logical lane carries its own MARKER, per receive cycle
  logic [1:0] seen_d;
  logic deskew_d;
  longint cycle;
  longint first;

  function automatic bit all_markers();
    int lanes;
    lanes = 16 >> rx_width;
    for (int l = 0; l < lanes; l++) begin
      int q;
      logic [31:0] word;
      q = int'(rx_map[5*l+:5]);
      if (q > 17) return 1'b0;
      word = phy_rx_data[32*q+:32];
      if (word[31:16] != 16'hDE5C || word[7:0] != 8'(l)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The receiver takes its counts at R2, two cycles after the port, and no
  // sooner than the cycle the mode is MARKER. From there it waits SETTLE
  // cycles and checks for CHECK more before raising deskew_ok, so the rise
  // can never come earlier than that.
  always @(posedge lclk) begin
    if (!rst_n) begin
      seen_d   <= '0;
      deskew_d <= 1'b0;
      cycle    <= 0;
      first    <= -1;
    end else begin
      cycle    <= cycle + 1;
      seen_d   <= {seen_d[0], all_markers()};
      deskew_d <= deskew_ok;
      if (rx_mode != M_MARKER && rx_mode != M_DATA) first <= -1;
      else if (first < 0 && rx_mode == M_MARKER && seen_d[1]) first <= cycle;
      if (deskew_ok && !deskew_d && rx_mode == M_MARKER) begin
        checks++;
        if (first < 0 || cycle - first < SETTLE + CHECK) begin
          errors++;
          $display("ERROR %m: deskew_ok %0d cycles after MARKER words at R2, expected %0d or more",
                   (first < 0) ? -1 : cycle - first, SETTLE + CHECK);
        end else if (checks <= 4) begin
          $display("%m: deskew_ok %0d cycles after MARKER words at R2", cycle - first);
        end
      end
    end
  end

  initial begin
    checks = 0;
    errors = 0;
  end

endmodule
