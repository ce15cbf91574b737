// Reset synchronizer, asynchronous assert and two-flop release

module cd_rst_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg rst_meta;
  reg rst_q;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      rst_meta <= 1'b0;
      rst_q    <= 1'b0;
    end else begin
      rst_meta <= 1'b1;
      rst_q    <= rst_meta;
    end
  end

  assign rst_out_n = rst_q;

endmodule
