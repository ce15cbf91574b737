// Formal harness for cd_async_fifo

module cd_async_fifo_fv #(
    parameter int WIDTH               = 2,
    parameter int ADDR_W              = 1,
    parameter int CROSS_RESET_CLOCKED = 0
) (
    input logic             wclk,
    input logic             wrst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             rclk,
    input logic             rrst_n,
    input logic             out_ready,
    input logic             pick
);

  localparam int DEPTH = 1 << ADDR_W;
  localparam int IDX_W = ADDR_W + 2;

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic             push;
  logic             pop;
  logic [IDX_W-1:0] push_count;
  logic [IDX_W-1:0] pop_count;
  logic [IDX_W-1:0] fill;
  logic             both_rst_n;
  logic             push_rst_n;
  logic             pop_rst_n;

  // Tracked push
  logic             tracked;
  logic [IDX_W-1:0] tracked_idx;
  logic [WIDTH-1:0] tracked_data;
  logic             tracked_out;
  logic             tracked_done;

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

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign fill = push_count - pop_count;

  // A reset of either side empties the FIFO at once. With clocked cross
  // resets the far side follows a few of its own cycles later, so each count
  // restarts with its own side and the checks wait until both sides run.
  generate
    if (CROSS_RESET_CLOCKED != 0) begin : g_clocked
      assign both_rst_n = u_dut.afifo_wrst_n && u_dut.afifo_rrst_n;
      assign push_rst_n = u_dut.afifo_wrst_n;
      assign pop_rst_n  = u_dut.afifo_rrst_n;
    end else begin : g_async
      assign both_rst_n = wrst_n && rrst_n;
      assign push_rst_n = both_rst_n;
      assign pop_rst_n  = both_rst_n;
    end
  endgenerate

  // Counts per side, modulo eight times the depth
  always_ff @(posedge wclk or negedge push_rst_n) begin
    if (!push_rst_n) push_count <= '0;
    else if (push) push_count <= push_count + 1'b1;
  end

  always_ff @(posedge rclk or negedge pop_rst_n) begin
    if (!pop_rst_n) pop_count <= '0;
    else if (pop) pop_count <= pop_count + 1'b1;
  end

  always_ff @(posedge wclk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      tracked     <= 1'b0;
      tracked_idx <= '0;
    end else if (push && pick && !tracked) begin
      tracked     <= 1'b1;
      tracked_idx <= push_count;
    end
  end

  always_ff @(posedge wclk) begin
    if (push && pick && !tracked) tracked_data <= in_data;
  end

  assign tracked_out = pop && tracked && !tracked_done && pop_count == tracked_idx;

  always_ff @(posedge rclk or negedge both_rst_n) begin
    if (!both_rst_n) tracked_done <= 1'b0;
    else if (tracked_out) tracked_done <= 1'b1;
  end

`ifdef FORMAL
  // Both sides start in reset. Later resets are free.
  logic fv_started = 1'b0;
  always_ff @(posedge wclk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!wrst_n && !rrst_n);

  // With clocked cross resets each side stays in reset for four edges of the
  // far clock, so that the far side takes the reset before this one leaves
  if (CROSS_RESET_CLOCKED != 0) begin : g_reset_length
    logic       wrst_went_low;
    logic       rrst_went_low;
    logic [2:0] wrst_low_edges;
    logic [2:0] rrst_low_edges;

    always_ff @(posedge rclk or negedge wrst_n) begin
      if (!wrst_n) wrst_went_low <= 1'b1;
      else wrst_went_low <= 1'b0;
    end

    always_ff @(posedge rclk) begin
      if (wrst_n) wrst_low_edges <= '0;
      else if (wrst_low_edges != 3'd7) wrst_low_edges <= wrst_low_edges + 1'b1;
    end

    always_ff @(posedge wclk or negedge rrst_n) begin
      if (!rrst_n) rrst_went_low <= 1'b1;
      else rrst_went_low <= 1'b0;
    end

    always_ff @(posedge wclk) begin
      if (rrst_n) rrst_low_edges <= '0;
      else if (rrst_low_edges != 3'd7) rrst_low_edges <= rrst_low_edges + 1'b1;
    end

    always_comb begin
      if (fv_started && wrst_n && wrst_went_low) assume (wrst_low_edges >= 3'd4);
      if (fv_started && rrst_n && rrst_went_low) assume (rrst_low_edges >= 3'd4);
    end
  end
`endif

  // Occupancy
  a_fill_range :
  assert property (@(posedge wclk) disable iff (!both_rst_n) fill <= IDX_W'(DEPTH));
  a_no_overflow :
  assert property (@(posedge wclk) disable iff (!both_rst_n) !(push && fill == IDX_W'(DEPTH)));
  a_no_underflow :
  assert property (@(posedge rclk) disable iff (!both_rst_n) !(pop && fill == '0));

  // Data order
  a_tracked_data :
  assert property (@(posedge rclk) disable iff (!both_rst_n)
      !(tracked_out && out_data != tracked_data));

  // Reachability
  c_full :
  cover property (@(posedge wclk) disable iff (!both_rst_n) !in_ready && fill == IDX_W'(DEPTH));
  c_tracked_out :
  cover property (@(posedge rclk) disable iff (!both_rst_n)
      tracked_out && tracked_idx == IDX_W'(DEPTH));

endmodule
