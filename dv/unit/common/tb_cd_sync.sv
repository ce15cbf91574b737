// cd_sync, cd_rst_sync and cd_clk_gate against cycle models

module tb_cd_sync (
    input  bit run,
    input  int seed,
    output bit done,
    output int errors
);

  localparam int CYCLES = 3000;
  localparam logic [3:0] RESET_VALUE = 4'hA;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic [3:0] sync_d = '0;
  logic [3:0] sync_q;
  logic       rst_in_n = 1'b1;
  logic       rst_out_n;
  logic       gate_en = 1'b0;
  logic       gate_test_en = 1'b0;
  logic       gate_clk;

  logic [3:0] sync_pipe           [2];
  int         rst_high_edges = 0;
  int         gated_edges = 0;
  int         expected_edges = 0;

  cd_sync #(
      .WIDTH      (4),
      .RESET_VALUE(RESET_VALUE)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sync_d),
      .q    (sync_q)
  );

  cd_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(rst_out_n)
  );

  cd_clk_gate u_clk_gate (
      .clk_in (clk),
      .en     (gate_en),
      .test_en(gate_test_en),
      .clk_out(gate_clk)
  );

  always #5 clk = run & ~clk;

  // Synchronizer delay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_pipe[0] <= RESET_VALUE;
      sync_pipe[1] <= RESET_VALUE;
    end else begin
      if (sync_q != sync_pipe[1]) begin
        $display("ERROR: cd_sync q %h, expected %h", sync_q, sync_pipe[1]);
        errors++;
      end
      sync_pipe[0] <= sync_d;
      sync_pipe[1] <= sync_pipe[0];
    end
  end

  always @(negedge clk) sync_d <= 4'($urandom());

  // Reset synchronizer releases on the second edge after rst_in_n rises
  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      rst_high_edges <= 0;
    end else begin
      if (rst_out_n != (rst_high_edges >= 2)) begin
        $display("ERROR: cd_rst_sync out %0b after %0d edges", rst_out_n, rst_high_edges);
        errors++;
      end
      rst_high_edges <= rst_high_edges + 1;
    end
  end

  always @(negedge rst_in_n) begin
    #0.1;
    if (rst_out_n !== 1'b0) begin
      $display("ERROR: cd_rst_sync did not assert with its input");
      errors++;
    end
  end

  // Clock gate passes the pulses whose enable was set before the rising edge
  always @(posedge clk) begin
    if (gate_en | gate_test_en) expected_edges++;
  end

  always @(posedge gate_clk) gated_edges++;

  initial begin
    wait (run);
    void'($urandom(seed));
    #1 rst_in_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    rst_in_n = 1'b1;

    // Enables and reset move at random points in either clock phase
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #($urandom_range(8) + 0.5);
      gate_en = $urandom_range(1);
      gate_test_en = ($urandom_range(9) == 0);
      if ($urandom_range(49) == 0) rst_in_n = 1'b0;
      else if (!rst_in_n && $urandom_range(3) == 0) rst_in_n = 1'b1;
      @(posedge clk or negedge clk);
    end

    @(negedge clk);
    gate_en = 1'b0;
    gate_test_en = 1'b0;
    repeat (2) @(negedge clk);
    if (gated_edges != expected_edges) begin
      $display("ERROR: cd_clk_gate passed %0d edges, expected %0d", gated_edges, expected_edges);
      errors++;
    end
    $display("sync: %0d gated edges, %0d errors", gated_edges, errors);
    done = 1'b1;
  end

endmodule
