// Formal harness for cd_fifo

module cd_fifo_fv #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             out_ready_probe,
    input logic             probe,
    input logic             pick_first,
    input logic             pick_second
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;
  logic             twin_in_ready;
  logic             twin_out_valid;
  logic [WIDTH-1:0] twin_out_data;
  logic [CNT_W-1:0] twin_count;
  logic             twin_out_ready;

  logic             push;
  logic             pop;
  logic [CNT_W-1:0] ref_count;
  logic [CNT_W-1:0] ahead;
  logic             probed;

  // Tracked transactions
  logic             first_live;
  logic [CNT_W-1:0] first_pos;
  logic [WIDTH-1:0] first_data;
  logic             second_live;
  logic             second_used;
  logic [CNT_W-1:0] second_pos;
  logic [WIDTH-1:0] second_data;
  logic             first_take;
  logic             second_take;
  logic             first_out;
  logic             second_out;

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

  // The twin sees the same inputs until the probe cycle, in which only its
  // out_ready differs. Equal in_ready there shows no path from out_ready.
  assign twin_out_ready = (probe && !probed) ? out_ready_probe : out_ready;

  cd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_twin (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (twin_in_ready),
      .in_data  (in_data),
      .out_valid(twin_out_valid),
      .out_ready(twin_out_ready),
      .out_data (twin_out_data),
      .count    (twin_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) probed <= 1'b0;
    else if (probe) probed <= 1'b1;
  end

  // Reference occupancy
  assign push  = in_valid && in_ready;
  assign pop   = out_valid && out_ready;
  assign ahead = ref_count - CNT_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_count <= '0;
    else ref_count <= ref_count + CNT_W'(push) - CNT_W'(pop);
  end

  // Two tracked pushes, the second one after the first
  assign first_take  = push && pick_first && !first_live && !second_used;
  assign second_take = push && pick_second && first_live && !second_used;
  assign first_out   = pop && first_live && first_pos == '0;
  assign second_out  = pop && second_live && second_pos == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_live  <= 1'b0;
      first_pos   <= '0;
      second_live <= 1'b0;
      second_used <= 1'b0;
      second_pos  <= '0;
    end else begin
      if (first_take) begin
        first_live <= 1'b1;
        first_pos  <= ahead;
      end else if (first_out) begin
        first_live <= 1'b0;
      end else if (pop && first_live) begin
        first_pos <= first_pos - 1'b1;
      end

      if (second_take) begin
        second_live <= 1'b1;
        second_used <= 1'b1;
        second_pos  <= ahead;
      end else if (second_out) begin
        second_live <= 1'b0;
      end else if (pop && second_live) begin
        second_pos <= second_pos - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_take) first_data <= in_data;
    if (second_take) second_data <= in_data;
  end

`ifdef FORMAL
  // Start in reset
  logic fv_started = 1'b0;
  always_ff @(posedge clk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!rst_n);
`endif

  // Flags follow the reference occupancy
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == ref_count);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_ready && ref_count == CNT_W'(DEPTH)));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_valid && ref_count == '0));
  a_full_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready || ref_count == CNT_W'(DEPTH));
  a_empty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid || ref_count == '0);

  // Data order
  a_first_data :
  assert property (@(posedge clk) disable iff (!rst_n) !(first_out && out_data != first_data));
  a_second_data :
  assert property (@(posedge clk) disable iff (!rst_n) !(second_out && out_data != second_data));
  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) !(second_out && first_live));
  a_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(first_live && first_pos >= ref_count));

  // in_ready does not look at out_ready
  a_ready_independent :
  assert property (@(posedge clk) disable iff (!rst_n) probed || in_ready == twin_in_ready);

  // Reachability
  c_full_pop :
  cover property (@(posedge clk) disable iff (!rst_n) ref_count == CNT_W'(DEPTH) && pop);
  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);
  c_second_out :
  cover property (@(posedge clk) disable iff (!rst_n) second_out);

endmodule
