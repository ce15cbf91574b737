// ALIGN lock reference for every receive lane of one die, from the words at
// its PHY port: eight equal ALIGN words in a row, and with FEC on a single
// word that breaks the run is skipped

module tb_cd_lan_lock (
    input  logic         lclk,
    input  logic         rst_n,
    input  logic         fec_on,
    input  logic [  2:0] rx_mode,
    input  logic [575:0] phy_rx_data,
    input  logic [ 17:0] align_ok,
    output int           checks,
    output int           errors
);

  localparam logic [2:0] M_QUIET = 3'd0;
  localparam logic [2:0] M_ALIGN = 3'd1;

  logic [575:0] word_r1;
  int run[18];
  int last[18];
  bit skipped[18];
  bit locked[18];

  always @(posedge lclk) begin
    if (!rst_n) begin
      for (int q = 0; q < 18; q++) begin
        run[q] = 0;
        last[q] = 0;
        skipped[q] = 1'b0;
        locked[q] = 1'b0;
      end
    end else begin
      for (int q = 0; q < 18; q++) begin
        logic [31:0] word;
        bit is_align;
        bit same;
        if (align_ok[q] != locked[q]) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR %m: receive lane %0d align_ok %0b, reference %0b at %0t", q,
                     align_ok[q], locked[q], $time);
          end
        end
        word = word_r1[32*q+:32];
        is_align = word[31:16] == 16'hA11C && word[15:5] == 11'd0 && word[4:0] < 5'd18;
        same = is_align && int'(word[4:0]) == last[q] && run[q] > 0;
        if (rx_mode == M_QUIET) begin
          run[q] = 0;
          skipped[q] = 1'b0;
          locked[q] = 1'b0;
        end else if (rx_mode == M_ALIGN && !locked[q]) begin
          if (fec_on && !same && !skipped[q] && run[q] > 0) begin
            skipped[q] = 1'b1;
          end else begin
            skipped[q] = 1'b0;
            if (!is_align) run[q] = 0;
            else if (same) run[q]++;
            else run[q] = 1;
            last[q] = int'(word[4:0]);
            if (run[q] == 8) begin
              locked[q] = 1'b1;
              checks++;
            end
          end
        end
      end
    end
    word_r1 <= phy_rx_data;
  end

  initial begin
    checks = 0;
    errors = 0;
  end

endmodule
