// Show-ahead FIFO in flops for any depth of one or more entries. The head
// entry drives out_data directly, and in_ready and out_valid come straight
// from registered full and empty flags. A full FIFO takes no push in the
// cycle it pops, because in_ready must not depend on out_ready.

module cd_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [          WIDTH-1:0] in_data,
    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [          WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer PTR_LAST = DEPTH - 1;
  localparam integer CNT_LAST = DEPTH - 1;
  localparam integer CNT_ONE = 1;

  reg  [WIDTH-1:0] fifo_mem    [0:DEPTH-1];
  reg  [PTR_W-1:0] fifo_wr_ptr;
  reg  [PTR_W-1:0] fifo_rd_ptr;
  reg  [CNT_W-1:0] fifo_count;
  reg              fifo_full;
  reg              fifo_empty;

  wire             fifo_push;
  wire             fifo_pop;

  assign in_ready  = ~fifo_full;
  assign out_valid = ~fifo_empty;
  assign out_data  = fifo_mem[fifo_rd_ptr];
  assign count     = fifo_count;

  assign fifo_push = in_valid & ~fifo_full;
  assign fifo_pop  = out_ready & ~fifo_empty;

  // Storage
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr] <= in_data;
    end
  end

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == PTR_LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == PTR_LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end
    end
  end

  // Occupancy and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count <= {CNT_W{1'b0}};
      fifo_full  <= 1'b0;
      fifo_empty <= 1'b1;
    end else if (fifo_push && !fifo_pop) begin
      fifo_count <= fifo_count + 1'b1;
      fifo_full  <= (fifo_count == CNT_LAST[CNT_W-1:0]);
      fifo_empty <= 1'b0;
    end else if (fifo_pop && !fifo_push) begin
      fifo_count <= fifo_count - 1'b1;
      fifo_full  <= 1'b0;
      fifo_empty <= (fifo_count == CNT_ONE[CNT_W-1:0]);
    end
  end

endmodule
