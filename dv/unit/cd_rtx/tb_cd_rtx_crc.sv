// CRC case of tb_cd_rtx: cd_rtx_crc against zlib on random flits, with
// stalls, bubbles and resets; idle unless +TEST=crc. The second field is
// zlib's CRC of the second half started from the first field.

module tb_cd_rtx_crc;

  import "DPI-C" function int unsigned cd_zlib_crc32(
    input bit [2047:0] data,
    input int unsigned len,
    input int unsigned start
  );

  localparam int FLITS = 4000;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic crc_en = 1'b0;
  logic crc_in_valid = 1'b0;
  logic crc_in_second = 1'b0;
  logic crc_in_chain = 1'b0;
  logic [511:0] crc_in_data = '0;
  wire crc_out_valid;
  wire [31:0] crc_out_value;

  bit [2047:0] flit;
  int beat;
  int flits_done;
  int checks;
  int errors;
  int cycles;
  int unsigned seed;
  int unsigned expected_q[$];
  bit active;
  string test_name;

  always #1 clk = ~clk;

  cd_rtx_crc dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .crc_en       (crc_en),
      .crc_in_valid (crc_in_valid),
      .crc_in_second(crc_in_second),
      .crc_in_chain (crc_in_chain),
      .crc_in_data  (crc_in_data),
      .crc_out_valid(crc_out_valid),
      .crc_out_value(crc_out_value)
  );

  // Random flit with a few structured patterns
  task automatic new_flit();
    int pattern;
    bit [2047:0] half;
    int unsigned first;
    pattern = $urandom_range(0, 9);
    for (int i = 0; i < 64; i++) flit[32*i+:32] = $urandom;
    case (pattern)
      0: flit = '0;
      1: flit = '1;
      2: begin
        flit = '0;
        flit[$urandom_range(0, 2047)] = 1'b1;
      end
      3: flit[2047:1024] = '0;
      default: ;
    endcase
    half = '0;
    half[991:0] = flit[991:0];
    first = cd_zlib_crc32(half, 124, 0);
    expected_q.push_back(first);
    half[991:0] = flit[2015:1024];
    expected_q.push_back(cd_zlib_crc32(half, 124, first));
    beat = 0;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    active = (test_name == "crc");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (active) begin
      void'($urandom(seed));
      new_flit();
    end
  end

  always @(posedge clk)
    if (active) begin
      cycles <= cycles + 1;
      if (cycles > WATCHDOG) begin
        $display("ERROR watchdog after %0d cycles", cycles);
        $display("TEST FAILED");
        $finish;
      end

      // Result check
      if (rst_n && crc_en && crc_out_valid) begin
        if (expected_q.size() == 0) begin
          $display("ERROR unexpected CRC %08x", crc_out_value);
          errors <= errors + 1;
        end else begin
          if (crc_out_value !== expected_q[0]) begin
            $display("ERROR flit %0d CRC %08x, zlib %08x", flits_done, crc_out_value,
                     expected_q[0]);
            errors <= errors + 1;
          end
          void'(expected_q.pop_front());
          checks <= checks + 1;
        end
      end

      // Stimulus
      if (rst_n && crc_en && crc_in_valid) begin
        if (beat == 3) begin
          flits_done <= flits_done + 1;
          new_flit();
        end else begin
          beat = beat + 1;
        end
      end
      if ($urandom_range(0, 999) == 0) begin
        rst_n <= 1'b0;
        expected_q.delete();
        new_flit();
      end else begin
        rst_n <= 1'b1;
      end
      crc_en <= $urandom_range(0, 3) != 0;
      crc_in_valid <= $urandom_range(0, 4) != 0;
      crc_in_second <= beat[0];
      crc_in_chain <= beat[1];
      crc_in_data <= flit[512*beat+:512];

      if (flits_done >= FLITS) begin
        if (errors == 0 && checks >= FLITS)
          $display("TEST PASSED (%0d CRC fields checked)", checks);
        else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
        $finish;
      end
    end

endmodule
