// Random traffic on one cd_fifo against a queue model

module tb_cd_fifo #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 4
) (
    input  bit run,
    input  int seed,
    output bit done,
    output int errors
);

  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int ITEMS = 3000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             in_valid = 1'b0;
  logic             in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic             out_valid;
  logic             out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;

  logic [WIDTH-1:0] model            [$];
  int               in_pct = 50;
  int               out_pct = 50;
  int               popped = 0;
  int               pushed = 0;

  cd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  always #5 clk = run & ~clk;

  // Check outputs against the model, then update it
  always @(posedge clk) begin
    if (rst_n) begin
      if (count != model.size()) begin
        $display("ERROR: fifo depth %0d count %0d, model holds %0d", DEPTH, count, model.size());
        errors++;
      end
      if (in_ready != (model.size() < DEPTH)) begin
        $display("ERROR: fifo depth %0d in_ready %0b with %0d held", DEPTH, in_ready, model.size());
        errors++;
      end
      if (out_valid != (model.size() > 0)) begin
        $display("ERROR: fifo depth %0d out_valid %0b with %0d held", DEPTH, out_valid,
                 model.size());
        errors++;
      end
      if (out_valid && out_ready) begin
        if (out_data != model[0]) begin
          $display("ERROR: fifo depth %0d popped %h, expected %h", DEPTH, out_data, model[0]);
          errors++;
        end
        void'(model.pop_front());
        popped++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushed++;
      end
    end
  end

  // Drive the next cycle
  always @(negedge clk) begin
    in_valid  <= ($urandom_range(99) < in_pct);
    in_data   <= WIDTH'({$urandom(), $urandom()});
    out_ready <= ($urandom_range(99) < out_pct);
  end

  task automatic reset_fifo();
    @(negedge clk);
    rst_n = 1'b0;
    model.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_phase(int cycles, int in_p, int out_p);
    in_pct  = in_p;
    out_pct = out_p;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int start_pops;
    wait (run);
    void'($urandom(seed));
    reset_fifo();

    // Mixed traffic, then fill and drain
    run_phase(ITEMS / 3, 50, 50);
    run_phase(200, 90, 10);
    run_phase(200, 10, 90);

    // Streaming rate with both sides always ready
    run_phase(20, 100, 100);
    start_pops = popped;
    run_phase(200, 100, 100);
    if (popped - start_pops < ((DEPTH > 1) ? 200 : 100)) begin
      $display("ERROR: fifo depth %0d moved %0d items in 200 streaming cycles", DEPTH,
               popped - start_pops);
      errors++;
    end

    // Reset under traffic
    run_phase(37, 70, 60);
    reset_fifo();
    run_phase(ITEMS / 3, 60, 40);

    // Drain
    run_phase(DEPTH + 4, 0, 100);
    if (model.size() != 0 || out_valid) begin
      $display("ERROR: fifo depth %0d not empty after drain", DEPTH);
      errors++;
    end
    $display("fifo depth %0d: %0d pushed, %0d popped, %0d errors", DEPTH, pushed, popped, errors);
    done = 1'b1;
  end

endmodule
