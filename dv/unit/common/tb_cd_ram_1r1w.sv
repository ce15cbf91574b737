// Random reads and writes on cd_ram_1r1w or its macro tiling against an array model

module tb_cd_ram_1r1w #(
    parameter int DEPTH  = 48,
    parameter int WIDTH  = 72,
    parameter int ADDR_W = 6,
    parameter bit TILED  = 1'b0
) (
    input  bit run,
    input  int seed,
    output bit done,
    output int errors
);

  localparam int OPS = 4000;

  logic              clk = 1'b0;
  logic              wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [ WIDTH-1:0] wr_data = '0;
  logic              rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] model                 [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expected_valid = 1'b0;
  logic [ WIDTH-1:0] held;
  bit                held_valid = 1'b0;
  int                reads = 0;
  int                noisy = 0;
  bit                scramble;

  if (TILED) begin : g_tiles
    cd_ram_1r1w_tiles #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .ADDR_W(ADDR_W)
    ) u_dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_flops
    cd_ram_1r1w #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .ADDR_W(ADDR_W)
    ) u_dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end

  always #5 clk = run & ~clk;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  // Read data is checked in the cycle after each read, and a read beside a
  // write to the same address sees old data
  always @(posedge clk) begin
    if (expected_valid && rd_data != expected) begin
      $display("ERROR: ram %0dx%0d read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
      errors++;
    end
    if (!expected_valid && held_valid && rd_data != held) begin
      noisy++;
    end
    expected_valid <= rd_en;
    if (rd_en) begin
      expected <= model[rd_addr];
      reads++;
    end
    if (expected_valid) begin
      held       <= rd_data;
      held_valid <= 1'b1;
    end
    if (wr_en) begin
      model[wr_addr] <= wr_data;
    end
  end

  initial begin
    wait (run);
    void'($urandom(seed));

    // Fill every word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(a);
      wr_data = random_word();
      rd_en   = 1'b0;
    end

    // Random mix, often on the same address
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      wr_en   = ($urandom_range(99) < 50);
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      rd_en   = ($urandom_range(99) < 50);
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
    end

    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (3) @(posedge clk);

    // Under +RAM_SCRAMBLE the model must have changed the data between reads
    scramble = $test$plusargs("RAM_SCRAMBLE");
    if (scramble && noisy == 0) begin
      $display("ERROR: ram %0dx%0d kept its read data under RAM_SCRAMBLE", DEPTH, WIDTH);
      errors++;
    end
    $display("ram %0dx%0d %s: %0d reads, %0d scrambled cycles, %0d errors", DEPTH, WIDTH,
             TILED ? "tiled" : "flops", reads, noisy, errors);
    done = 1'b1;
  end

endmodule
