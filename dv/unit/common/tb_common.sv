// Wrapper testbench top, one case per run picked by +TEST

module tb_common;

  localparam int WATCHDOG_NS = 2_000_000;

  string       test_name;
  int          seed = 1;

  // Cases
  bit          run_fifo;
  bit          run_async;
  bit          run_ram;
  bit          run_sync;
  bit          run_rst_hold;

  bit    [5:0] fifo_done;
  int          fifo_errors  [6];
  bit          async_done;
  int          async_errors;
  bit          run_async_clocked;
  bit          async_clocked_done;
  int          async_clocked_errors;
  bit    [3:0] ram_done;
  int          ram_errors   [4];
  bit          sync_done;
  int          sync_errors;
  bit          rst_hold_done;
  int          rst_hold_errors;

  tb_cd_fifo #(
      .DEPTH(1)
  ) u_fifo_1 (
      .run(run_fifo),
      .seed(seed),
      .done(fifo_done[0]),
      .errors(fifo_errors[0])
  );
  tb_cd_fifo #(
      .DEPTH(2)
  ) u_fifo_2 (
      .run(run_fifo),
      .seed(seed + 1),
      .done(fifo_done[1]),
      .errors(fifo_errors[1])
  );
  tb_cd_fifo #(
      .DEPTH(3)
  ) u_fifo_3 (
      .run(run_fifo),
      .seed(seed + 2),
      .done(fifo_done[2]),
      .errors(fifo_errors[2])
  );
  tb_cd_fifo #(
      .DEPTH(4),
      .WIDTH(1)
  ) u_fifo_4 (
      .run(run_fifo),
      .seed(seed + 3),
      .done(fifo_done[3]),
      .errors(fifo_errors[3])
  );
  tb_cd_fifo #(
      .DEPTH(5),
      .WIDTH(40)
  ) u_fifo_5 (
      .run(run_fifo),
      .seed(seed + 4),
      .done(fifo_done[4]),
      .errors(fifo_errors[4])
  );
  tb_cd_fifo #(
      .DEPTH(8)
  ) u_fifo_8 (
      .run(run_fifo),
      .seed(seed + 5),
      .done(fifo_done[5]),
      .errors(fifo_errors[5])
  );

  tb_cd_async_fifo u_async (
      .run(run_async),
      .seed(seed),
      .done(async_done),
      .errors(async_errors)
  );

  tb_cd_async_fifo #(
      .CROSS_RESET_CLOCKED(1)
  ) u_async_clocked (
      .run(run_async_clocked),
      .seed(seed),
      .done(async_clocked_done),
      .errors(async_clocked_errors)
  );

  tb_cd_ram_1r1w #(
      .DEPTH (48),
      .WIDTH (72),
      .ADDR_W(6),
      .TILED (1'b0)
  ) u_ram_flops (
      .run(run_ram),
      .seed(seed),
      .done(ram_done[0]),
      .errors(ram_errors[0])
  );
  tb_cd_ram_1r1w #(
      .DEPTH (192),
      .WIDTH (512),
      .ADDR_W(8),
      .TILED (1'b1)
  ) u_ram_192 (
      .run(run_ram),
      .seed(seed + 1),
      .done(ram_done[1]),
      .errors(ram_errors[1])
  );
  tb_cd_ram_1r1w #(
      .DEPTH (128),
      .WIDTH (100),
      .ADDR_W(7),
      .TILED (1'b1)
  ) u_ram_128 (
      .run(run_ram),
      .seed(seed + 2),
      .done(ram_done[2]),
      .errors(ram_errors[2])
  );
  tb_cd_ram_1r1w #(
      .DEPTH (32),
      .WIDTH (140),
      .ADDR_W(5),
      .TILED (1'b1)
  ) u_ram_32 (
      .run(run_ram),
      .seed(seed + 3),
      .done(ram_done[3]),
      .errors(ram_errors[3])
  );

  tb_cd_sync u_sync (
      .run(run_sync),
      .seed(seed),
      .done(sync_done),
      .errors(sync_errors)
  );

  tb_cd_rst_sync_hold u_rst_hold (
      .run(run_rst_hold),
      .seed(seed),
      .done(rst_hold_done),
      .errors(rst_hold_errors)
  );

  function automatic int sum(int values[]);
    int total = 0;
    foreach (values[i]) total += values[i];
    return total;
  endfunction

  task automatic finish(int errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("ERROR: no +TEST given");
      finish(1);
    end
    void'($value$plusargs("SEED=%d", seed));
    $display("test %s seed %0d", test_name, seed);

    case (test_name)
      "fifo": begin
        run_fifo = 1'b1;
        wait (&fifo_done);
        finish(sum(fifo_errors));
      end
      "async_fifo": begin
        run_async = 1'b1;
        wait (async_done);
        finish(async_errors);
      end
      "async_fifo_clocked": begin
        run_async_clocked = 1'b1;
        wait (async_clocked_done);
        finish(async_clocked_errors);
      end
      "ram": begin
        run_ram = 1'b1;
        wait (&ram_done);
        finish(sum(ram_errors));
      end
      "sync": begin
        run_sync = 1'b1;
        wait (sync_done);
        finish(sync_errors);
      end
      "rst_sync_hold": begin
        run_rst_hold = 1'b1;
        wait (rst_hold_done);
        finish(rst_hold_errors);
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        finish(1);
      end
    endcase
  end

  // Simulated-time watchdog
  initial begin
    #(WATCHDOG_NS * 1ns);
    $display("ERROR: watchdog expired at %0t", $time);
    finish(1);
  end

endmodule
