// Assertions for cd_async_fifo

module cd_async_fifo_chk #(
    parameter integer WIDTH               = 54,
    parameter integer ADDR_W              = 2,
    parameter integer CROSS_RESET_CLOCKED = 0
) (
    input logic             wclk,
    input logic             wrst_n_port,
    input logic             wrst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             rclk,
    input logic             rrst_n_port,
    input logic             rrst_n,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [ ADDR_W:0] wr_bin,
    input logic [ ADDR_W:0] wr_gray,
    input logic [ ADDR_W:0] rd_bin,
    input logic [ ADDR_W:0] rd_gray
);

  localparam integer DEPTH = 1 << ADDR_W;

  logic [ADDR_W:0] fill;

  assign fill = wr_bin - rd_bin;

  // Gray pointers match their binary copies and step one bit at a time
  a_wr_gray :
  assert property (@(posedge wclk) disable iff (!wrst_n) wr_gray == (wr_bin ^ (wr_bin >> 1)));
  a_rd_gray :
  assert property (@(posedge rclk) disable iff (!rrst_n) rd_gray == (rd_bin ^ (rd_bin >> 1)));
  a_wr_gray_step :
  assert property (@(posedge wclk) disable iff (!wrst_n) ##1 $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1);
  a_rd_gray_step :
  assert property (@(posedge rclk) disable iff (!rrst_n) ##1 $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1);

  // No overflow and no underflow
  a_fill_wclk :
  assert property (@(posedge wclk) disable iff (!wrst_n || !rrst_n) fill <= DEPTH);
  a_fill_rclk :
  assert property (@(posedge rclk) disable iff (!wrst_n || !rrst_n) fill <= DEPTH);
  a_push_not_full :
  assert property (@(posedge wclk) disable iff (!wrst_n || !rrst_n)
      in_valid && in_ready |-> fill < DEPTH);
  a_pop_not_empty :
  assert property (@(posedge rclk) disable iff (!wrst_n || !rrst_n)
      out_valid && out_ready |-> fill != 0);

  // Head entry holds until popped
  a_head_stable :
  assert property (@(posedge rclk) disable iff (!rrst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // No transfer accepted in reset. The first edge in reset is skipped, since
  // a reset held from time zero has no edge to act on before it.
  a_wr_reset_closed :
  assert property (@(posedge wclk) !wrst_n && $past(!wrst_n) |-> !in_ready);
  a_rd_reset_closed :
  assert property (@(posedge rclk) !rrst_n && $past(!rrst_n) |-> !out_valid);

  // With clocked cross resets a port moves only at its own clock edge or
  // with its own side's reset, never when the far side alone resets
  realtime wclk_edge = 0.0;
  realtime rclk_edge = 0.0;
  logic    wr_started = 1'b0;
  logic    rd_started = 1'b0;
  logic    out_valid_last = 1'b0;

  always @(posedge wclk) begin
    wclk_edge = $realtime;
    if (wrst_n_port === 1'b0) wr_started = 1'b1;
  end

  always @(posedge rclk) begin
    rclk_edge = $realtime;
    if (rrst_n_port === 1'b0) rd_started = 1'b1;
  end

  always @(in_ready) begin
    if (CROSS_RESET_CLOCKED != 0 && wr_started && wrst_n_port === 1'b1 &&
        $realtime != wclk_edge)
      $error("in_ready changed between write clock edges");
  end

  always @(out_valid or out_data) begin
    if (CROSS_RESET_CLOCKED != 0 && rd_started && rrst_n_port === 1'b1 &&
        $realtime != rclk_edge && (out_valid === 1'b1 || out_valid_last === 1'b1))
      $error("read port changed between read clock edges");
    out_valid_last = out_valid;
  end

  // Known values after reset
  a_known_wr :
  assert property (@(posedge wclk) disable iff (!wrst_n) !$isunknown({in_ready, wr_bin, wr_gray}));
  a_known_rd :
  assert property (@(posedge rclk) disable iff (!rrst_n) !$isunknown({out_valid, rd_bin, rd_gray}));

endmodule

bind cd_async_fifo cd_async_fifo_chk #(
    .WIDTH              (WIDTH),
    .ADDR_W             (ADDR_W),
    .CROSS_RESET_CLOCKED(CROSS_RESET_CLOCKED)
) u_cd_async_fifo_chk (
    .wclk       (wclk),
    .wrst_n_port(wrst_n),
    .wrst_n     (afifo_wrst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .rclk       (rclk),
    .rrst_n_port(rrst_n),
    .rrst_n     (afifo_rrst_n),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .wr_bin   (afifo_wr_bin),
    .wr_gray  (afifo_wr_gray),
    .rd_bin   (afifo_rd_bin),
    .rd_gray  (afifo_rd_gray)
);
