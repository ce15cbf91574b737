// Macro tiling for cd_ram_1r1w. The array is cut into rows of macro depth
// and columns of macro width, and only the row that is addressed is enabled.
// The macro is picked from the depth: fakeregfile_32x46 up to 32 words,
// fakeregfile_128x64 for multiples of 128 and fakeregfile_64x64 otherwise.

module cd_ram_1r1w_tiles #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 512,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // Macro kinds
  localparam integer KIND_32X46 = 0;
  localparam integer KIND_64X64 = 1;
  localparam integer KIND_128X64 = 2;

  localparam integer KIND = (DEPTH <= 32) ? KIND_32X46 :
                            ((DEPTH % 128) == 0) ? KIND_128X64 : KIND_64X64;
  localparam integer MACRO_DEPTH = (KIND == KIND_32X46) ? 32 : (KIND == KIND_64X64) ? 64 : 128;
  localparam integer MACRO_WIDTH = (KIND == KIND_32X46) ? 46 : 64;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  // Tiling
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer EXT_W = (ADDR_W > MACRO_ADDR_W + ROW_W) ? ADDR_W : MACRO_ADDR_W + ROW_W;
  localparam integer PAD_W = COLS * MACRO_WIDTH;

  wire    [     EXT_W-1:0] tile_wr_addr;
  wire    [     EXT_W-1:0] tile_rd_addr;
  wire    [     ROW_W-1:0] tile_wr_row;
  wire    [     ROW_W-1:0] tile_rd_row;
  wire    [     PAD_W-1:0] tile_wr_data;
  wire    [ROWS*PAD_W-1:0] tile_rd_data;
  reg     [     ROW_W-1:0] tile_rd_row_q;
  reg     [     PAD_W-1:0] tile_rd_mux;
  integer                  mux_row;

  assign tile_wr_addr = {{(EXT_W - ADDR_W) {1'b0}}, wr_addr};
  assign tile_rd_addr = {{(EXT_W - ADDR_W) {1'b0}}, rd_addr};
  assign tile_wr_row  = (ROWS > 1) ? tile_wr_addr[MACRO_ADDR_W+:ROW_W] : {ROW_W{1'b0}};
  assign tile_rd_row  = (ROWS > 1) ? tile_rd_addr[MACRO_ADDR_W+:ROW_W] : {ROW_W{1'b0}};
  assign tile_wr_data = {{(PAD_W - WIDTH) {1'b0}}, wr_data};

  // Output row select
  always @(posedge clk) begin
    if (rd_en) begin
      tile_rd_row_q <= tile_rd_row;
    end
  end

  always @(*) begin
    tile_rd_mux = tile_rd_data[PAD_W-1:0];
    for (mux_row = 1; mux_row < ROWS; mux_row = mux_row + 1) begin
      if (tile_rd_row_q == mux_row[ROW_W-1:0]) begin
        tile_rd_mux = tile_rd_data[mux_row*PAD_W+:PAD_W];
      end
    end
  end

  assign rd_data = tile_rd_mux[WIDTH-1:0];

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_ID = row;
      wire row_rd_en = rd_en && (tile_rd_row == ROW_ID);
      wire row_wr_en = wr_en && (tile_wr_row == ROW_ID);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        if (KIND == KIND_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(tile_rd_data[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
              .raddr_in (tile_rd_addr[MACRO_ADDR_W-1:0]),
              .ren_in   (row_rd_en),
              .wdata_in (tile_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .waddr_in (tile_wr_addr[MACRO_ADDR_W-1:0]),
              .wen_in   (row_wr_en),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(tile_rd_data[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
              .raddr_in (tile_rd_addr[MACRO_ADDR_W-1:0]),
              .ren_in   (row_rd_en),
              .wdata_in (tile_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .waddr_in (tile_wr_addr[MACRO_ADDR_W-1:0]),
              .wen_in   (row_wr_en),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(tile_rd_data[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
              .raddr_in (tile_rd_addr[MACRO_ADDR_W-1:0]),
              .ren_in   (row_rd_en),
              .wdata_in (tile_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .waddr_in (tile_wr_addr[MACRO_ADDR_W-1:0]),
              .wen_in   (row_wr_en),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end
      end
    end
  endgenerate

endmodule
