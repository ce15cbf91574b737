// Random traffic through cd_async_fifo against a queue model

module tb_cd_async_fifo #(
    parameter int WIDTH               = 54,
    parameter int ADDR_W              = 2,
    parameter int CROSS_RESET_CLOCKED = 0
) (
    input  bit run,
    input  int seed,
    output bit done,
    output int errors
);

  localparam int ITEMS = 2000;

  logic                wclk = 1'b0;
  logic                rclk = 1'b0;
  logic                wrst_n = 1'b1;
  logic                rrst_n = 1'b1;
  logic                in_valid = 1'b0;
  logic                in_ready;
  logic    [WIDTH-1:0] in_data = '0;
  logic                out_valid;
  logic                out_ready = 1'b0;
  logic    [WIDTH-1:0] out_data;

  logic    [WIDTH-1:0] model              [$];
  realtime             wclk_half = 1.0415;
  realtime             rclk_half = 5.0;
  int                  in_pct = 70;
  int                  out_pct = 70;
  int                  pushed = 0;
  int                  popped = 0;
  int                  resets = 0;

  cd_async_fifo #(
      .WIDTH              (WIDTH),
      .ADDR_W             (ADDR_W),
      .CROSS_RESET_CLOCKED(CROSS_RESET_CLOCKED)
  ) u_dut (
      .wclk     (wclk),
      .wrst_n   (wrst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .rclk     (rclk),
      .rrst_n   (rrst_n),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  initial begin
    int period_ps;
    if ($value$plusargs("WCLK_PS=%d", period_ps)) wclk_half = period_ps / 2000.0;
    if ($value$plusargs("RCLK_PS=%d", period_ps)) rclk_half = period_ps / 2000.0;
    wait (run);
    forever #(wclk_half) wclk = ~wclk;
  end

  initial begin
    wait (run);
    #(rclk_half / 3.0);
    forever #(rclk_half) rclk = ~rclk;
  end

  // The first edge in reset is not checked. A reset held from time zero, or
  // one combined with a flop that starts random, only acts on that edge.
  bit wr_reset_seen = 1'b0;
  bit rd_reset_seen = 1'b0;

  // Write side
  always @(posedge wclk) begin
    if (!wrst_n && wr_reset_seen && in_ready) begin
      $display("ERROR: async fifo in_ready during write reset at %0t", $realtime);
      errors++;
    end
    wr_reset_seen <= !wrst_n;
    if (wrst_n && in_valid && in_ready) begin
      model.push_back(in_data);
      pushed++;
    end
  end

  always @(negedge wclk) begin
    in_valid <= (pushed < ITEMS) && ($urandom_range(99) < in_pct);
    in_data  <= WIDTH'({$urandom(), $urandom()});
  end

  // Read side
  always @(posedge rclk) begin
    if (!rrst_n && rd_reset_seen && out_valid) begin
      $display("ERROR: async fifo out_valid during read reset at %0t", $realtime);
      errors++;
    end
    rd_reset_seen <= !rrst_n;
    if (rrst_n) begin
      if (out_valid && model.size() == 0) begin
        $display("ERROR: async fifo out_valid with nothing written");
        errors++;
      end
      if (out_valid && out_ready && model.size() != 0) begin
        if (out_data != model[0]) begin
          $display("ERROR: async fifo popped %h, expected %h", out_data, model[0]);
          errors++;
        end
        void'(model.pop_front());
        popped++;
      end
    end
  end

  always @(negedge rclk) begin
    out_ready <= ($urandom_range(99) < out_pct);
  end

  // A reset of either side alone empties the FIFO once both sides are in
  // reset. With clocked cross resets the other side keeps moving for a few of
  // its own cycles first, and the reset is held for four of them so that the
  // other side has taken it before this side leaves reset.
  always @(negedge (u_dut.afifo_wrst_n | u_dut.afifo_rrst_n)) model.delete();

  task automatic reset_write_side();
    @(negedge wclk);
    wrst_n = 1'b0;
    resets++;
    repeat ($urandom_range(4, 1)) @(negedge wclk);
    if (CROSS_RESET_CLOCKED != 0) repeat (4) @(negedge rclk);
    wrst_n = 1'b1;
  endtask

  task automatic reset_read_side();
    @(negedge rclk);
    rrst_n = 1'b0;
    resets++;
    repeat ($urandom_range(4, 1)) @(negedge rclk);
    if (CROSS_RESET_CLOCKED != 0) repeat (4) @(negedge wclk);
    rrst_n = 1'b1;
  endtask

  initial begin
    int cycles;
    wait (run);
    void'($urandom(seed));
    #0.5;
    wrst_n = 1'b0;
    rrst_n = 1'b0;
    fork
      begin
        repeat (3) @(posedge wclk);
        wrst_n = 1'b1;
      end
      begin
        repeat (3) @(posedge rclk);
        rrst_n = 1'b1;
      end
    join

    // Bursty rates on both sides, with lone resets of each side, until
    // every item is written and the FIFO has drained
    cycles = 0;
    while ((pushed < ITEMS || model.size() != 0) && cycles < 40 * ITEMS) begin
      @(posedge rclk);
      cycles++;
      if (cycles % 400 == 0) begin
        in_pct  = $urandom_range(100, 10);
        out_pct = $urandom_range(100, 10);
      end
      if (cycles % 1000 == 500) reset_write_side();
      if (cycles % 1000 == 0) reset_read_side();
    end
    if (pushed != ITEMS || model.size() != 0) begin
      $display("ERROR: async fifo stuck with %0d written and %0d held", pushed, model.size());
      errors++;
    end
    if (resets == 0) begin
      $display("ERROR: async fifo run ended before any lone reset");
      errors++;
    end
    repeat (8) @(posedge rclk);
    if (out_valid || model.size() != 0) begin
      $display("ERROR: async fifo not empty at the end");
      errors++;
    end
    $display("async fifo wclk %.3f ns rclk %.3f ns: %0d pushed, %0d popped, %0d resets, %0d errors",
             2 * wclk_half, 2 * rclk_half, pushed, popped, resets, errors);
    done = 1'b1;
  end

endmodule
