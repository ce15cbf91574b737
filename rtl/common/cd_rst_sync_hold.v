// Reset synchronizer whose release also waits for release_ok. The input
// asserts the output at once. After it rises, release_ok must be seen high at
// a clock edge before the usual two-flop release starts.

module cd_rst_sync_hold (
    input  wire clk,
    input  wire rst_in_n,
    input  wire release_ok,
    output wire rst_out_n
);

  reg rst_ok;
  reg rst_meta;
  reg rst_q;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      rst_ok   <= 1'b0;
      rst_meta <= 1'b0;
      rst_q    <= 1'b0;
    end else begin
      rst_ok   <= rst_ok | release_ok;
      rst_meta <= rst_ok;
      rst_q    <= rst_meta;
    end
  end

  assign rst_out_n = rst_q;

endmodule
