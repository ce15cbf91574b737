// Dual-clock FIFO of 2**ADDR_W entries with Gray-coded pointers. Each side
// keeps a binary and a Gray pointer one bit wider than the address, and sees
// the other side's Gray pointer through a cd_sync. Flags are registered, so
// full and empty are pessimistic by the synchronizer delay. A reset of either
// side empties the whole FIFO. With CROSS_RESET_CLOCKED set, the reset of one
// side reaches the other through a synchronizer, so the other side's flops
// only ever change at its own clock edge.

module cd_async_fifo #(
    parameter integer WIDTH               = 54,
    parameter integer ADDR_W              = 2,
    parameter integer CROSS_RESET_CLOCKED = 0
) (
    input  wire             wclk,
    input  wire             wrst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    input  wire             rclk,
    input  wire             rrst_n,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer PTR_W = ADDR_W + 1;
  localparam [PTR_W-1:0] FULL_FLIP = 3 << (PTR_W - 2);

  reg  [WIDTH-1:0] afifo_mem          [0:DEPTH-1];

  // Resets
  wire             afifo_rrst_wclk_n;
  wire             afifo_wrst_rclk_n;
  wire             afifo_wrst_n;
  wire             afifo_rrst_n;

  // Write side
  reg  [PTR_W-1:0] afifo_wr_bin;
  reg  [PTR_W-1:0] afifo_wr_gray;
  reg              afifo_wr_full;
  wire [PTR_W-1:0] afifo_wr_bin_next;
  wire [PTR_W-1:0] afifo_wr_gray_next;
  wire [PTR_W-1:0] afifo_rd_gray_wclk;
  wire             afifo_push;

  // Read side
  reg  [PTR_W-1:0] afifo_rd_bin;
  reg  [PTR_W-1:0] afifo_rd_gray;
  reg              afifo_rd_empty;
  wire [PTR_W-1:0] afifo_rd_bin_next;
  wire [PTR_W-1:0] afifo_rd_gray_next;
  wire [PTR_W-1:0] afifo_wr_gray_rclk;
  wire             afifo_pop;

  // Each side also resets with the other, because a lone reset of one side
  // would leave the two pointers out of step.
  generate
    if (CROSS_RESET_CLOCKED != 0) begin : g_clocked
      wire afifo_rrst_caught_n;
      wire afifo_wrst_caught_n;

      // The catch flops hold a short reset of the far side until the
      // synchronizer behind them has seen it, and the synchronizer asserts
      // it at our own clock edge. Logic that samples our port outside our
      // own reset then never sees it change between edges.
      cd_rst_sync u_rrst_catch (
          .clk      (wclk),
          .rst_in_n (rrst_n),
          .rst_out_n(afifo_rrst_caught_n)
      );

      cd_sync #(
          .WIDTH      (1),
          .RESET_VALUE(1'b0)
      ) u_rrst_wclk (
          .clk  (wclk),
          .rst_n(wrst_n),
          .d    (afifo_rrst_caught_n),
          .q    (afifo_rrst_wclk_n)
      );

      cd_rst_sync u_wrst_catch (
          .clk      (rclk),
          .rst_in_n (wrst_n),
          .rst_out_n(afifo_wrst_caught_n)
      );

      cd_sync #(
          .WIDTH      (1),
          .RESET_VALUE(1'b0)
      ) u_wrst_rclk (
          .clk  (rclk),
          .rst_n(rrst_n),
          .d    (afifo_wrst_caught_n),
          .q    (afifo_wrst_rclk_n)
      );
    end else begin : g_async
      cd_rst_sync u_rrst_wclk (
          .clk      (wclk),
          .rst_in_n (rrst_n),
          .rst_out_n(afifo_rrst_wclk_n)
      );

      cd_rst_sync u_wrst_rclk (
          .clk      (rclk),
          .rst_in_n (wrst_n),
          .rst_out_n(afifo_wrst_rclk_n)
      );
    end
  endgenerate

  assign afifo_wrst_n       = wrst_n & afifo_rrst_wclk_n;
  assign afifo_rrst_n       = rrst_n & afifo_wrst_rclk_n;

  // Write pointer and full flag
  assign in_ready           = ~afifo_wr_full;
  assign afifo_push         = in_valid & ~afifo_wr_full;
  assign afifo_wr_bin_next  = afifo_wr_bin + {{(PTR_W - 1) {1'b0}}, afifo_push};
  assign afifo_wr_gray_next = afifo_wr_bin_next ^ (afifo_wr_bin_next >> 1);

  always @(posedge wclk) begin
    if (afifo_push) begin
      afifo_mem[afifo_wr_bin[ADDR_W-1:0]] <= in_data;
    end
  end

  always @(posedge wclk or negedge afifo_wrst_n) begin
    if (!afifo_wrst_n) begin
      afifo_wr_bin  <= {PTR_W{1'b0}};
      afifo_wr_gray <= {PTR_W{1'b0}};
      afifo_wr_full <= 1'b1;
    end else begin
      afifo_wr_bin  <= afifo_wr_bin_next;
      afifo_wr_gray <= afifo_wr_gray_next;
      afifo_wr_full <= (afifo_wr_gray_next == (afifo_rd_gray_wclk ^ FULL_FLIP));
    end
  end

  cd_sync #(
      .WIDTH      (PTR_W),
      .RESET_VALUE({PTR_W{1'b0}})
  ) u_rd_gray_sync (
      .clk  (wclk),
      .rst_n(afifo_wrst_n),
      .d    (afifo_rd_gray),
      .q    (afifo_rd_gray_wclk)
  );

  // Read pointer and empty flag
  assign out_valid          = ~afifo_rd_empty;
  assign out_data           = afifo_mem[afifo_rd_bin[ADDR_W-1:0]];
  assign afifo_pop          = out_ready & ~afifo_rd_empty;
  assign afifo_rd_bin_next  = afifo_rd_bin + {{(PTR_W - 1) {1'b0}}, afifo_pop};
  assign afifo_rd_gray_next = afifo_rd_bin_next ^ (afifo_rd_bin_next >> 1);

  always @(posedge rclk or negedge afifo_rrst_n) begin
    if (!afifo_rrst_n) begin
      afifo_rd_bin   <= {PTR_W{1'b0}};
      afifo_rd_gray  <= {PTR_W{1'b0}};
      afifo_rd_empty <= 1'b1;
    end else begin
      afifo_rd_bin   <= afifo_rd_bin_next;
      afifo_rd_gray  <= afifo_rd_gray_next;
      afifo_rd_empty <= (afifo_rd_gray_next == afifo_wr_gray_rclk);
    end
  end

  cd_sync #(
      .WIDTH      (PTR_W),
      .RESET_VALUE({PTR_W{1'b0}})
  ) u_wr_gray_sync (
      .clk  (rclk),
      .rst_n(afifo_rrst_n),
      .d    (afifo_wr_gray),
      .q    (afifo_wr_gray_rclk)
  );

endmodule
