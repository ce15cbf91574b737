// Multi-bit value crossing with a toggle handshake. The source captures the
// value into a holding register and flips its request toggle, and the
// destination copies the holding register once it sees the toggle change, so
// the bus is only sampled while it is stable.

module cd_reg_xfer #(
    parameter integer WIDTH = 32,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             src_clk,
    input  wire             src_rst_n,
    input  wire             src_send,
    input  wire [WIDTH-1:0] src_data,
    output wire             src_busy,
    input  wire             dst_clk,
    input  wire             dst_rst_n,
    output wire             dst_valid,
    output wire [WIDTH-1:0] dst_data
);

  reg  [WIDTH-1:0] xfer_hold;
  reg              xfer_req;
  wire             xfer_ack_src;
  reg              xfer_ack;
  wire             xfer_req_dst;
  reg  [WIDTH-1:0] xfer_data_q;
  reg              xfer_valid_q;

  assign src_busy  = xfer_req ^ xfer_ack_src;
  assign dst_valid = xfer_valid_q;
  assign dst_data  = xfer_data_q;

  // Source side
  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      xfer_hold <= RESET_VALUE;
      xfer_req  <= 1'b0;
    end else if (src_send && !src_busy) begin
      xfer_hold <= src_data;
      xfer_req  <= ~xfer_req;
    end
  end

  cd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (xfer_ack),
      .q    (xfer_ack_src)
  );

  // Destination side
  cd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (xfer_req),
      .q    (xfer_req_dst)
  );

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      xfer_ack     <= 1'b0;
      xfer_data_q  <= RESET_VALUE;
      xfer_valid_q <= 1'b0;
    end else begin
      xfer_valid_q <= xfer_req_dst ^ xfer_ack;
      if (xfer_req_dst ^ xfer_ack) begin
        xfer_ack    <= xfer_req_dst;
        xfer_data_q <= xfer_hold;
      end
    end
  end

endmodule
