// Two-flop synchronizer

module cd_sync #(
    parameter integer WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  reg [WIDTH-1:0] sync_meta;
  reg [WIDTH-1:0] sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta <= RESET_VALUE;
      sync_q    <= RESET_VALUE;
    end else begin
      sync_meta <= d;
      sync_q    <= sync_meta;
    end
  end

  assign q = sync_q;

endmodule
