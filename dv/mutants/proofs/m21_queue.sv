// The AW queue of cd_axm_wr, WIDTH bits wide and DEPTH entries deep,
// carrying a PAYLOAD-bit message
module m21_queue #(
    parameter integer PAYLOAD = 1,
    parameter integer WIDTH   = 1,
    parameter integer DEPTH   = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [PAYLOAD-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [PAYLOAD-1:0] out_data
);
  wire [WIDTH-1:0] queue_out;

  cd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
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

  assign out_data = queue_out[PAYLOAD-1:0];
endmodule
