// The AW queue of cd_axm_wr with its 93-bit payload, at either queue width
module m21_queue #(
    parameter integer WIDTH = 93
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    output wire        in_ready,
    input  wire [92:0] in_data,
    output wire        out_valid,
    input  wire        out_ready,
    output wire [92:0] out_data
);
  wire [WIDTH-1:0] queue_out;

  cd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(2)
  ) u_awq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (queue_out),
      .count    ()
  );

  assign out_data = queue_out[92:0];
endmodule
