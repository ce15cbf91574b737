// Assertions for cd_ram_1r1w

module cd_ram_1r1w_chk #(
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // Enables are always known, since the array has no reset
  a_known_en :
  assert property (@(posedge clk) !$isunknown({wr_en, rd_en}));

  // Addresses in range
  a_wr_addr :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr) && wr_addr < DEPTH);
  a_rd_addr :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr) && rd_addr < DEPTH);

endmodule

bind cd_ram_1r1w cd_ram_1r1w_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_cd_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind cd_ram_1r1w_tiles cd_ram_1r1w_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_cd_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
