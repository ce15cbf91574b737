// Raw flit beat queue in a 16 x 512 RAM. The RAM's read register is the head
// of the queue: a word is read as soon as the head is free or being taken,
// so a steady stream leaves one beat per cycle after one cycle of fill. The
// macros keep read data for one cycle only, so a head that is not taken is
// read again every cycle, and its word stays reserved until it leaves.

module cd_stm_rawq (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         rawq_clear,
    input  wire         rawq_in_valid,
    output wire         rawq_in_ready,
    input  wire [511:0] rawq_in_data,
    output wire         rawq_out_valid,
    input  wire         rawq_out_ready,
    output wire [511:0] rawq_out_data,
    output wire         rawq_busy
);

  localparam integer DEPTH = 16;
  localparam integer ADDR_W = 4;
  localparam [ADDR_W:0] FULL = DEPTH[ADDR_W:0];

  reg  [ADDR_W-1:0] rawq_wr_ptr;
  reg  [ADDR_W-1:0] rawq_rd_ptr;
  reg  [  ADDR_W:0] rawq_stored;
  reg               rawq_head;
  wire              rawq_push;
  wire              rawq_pop;
  wire              rawq_read;
  wire              rawq_hold;
  wire [ADDR_W-1:0] rawq_head_ptr;

  assign rawq_in_ready = (rawq_stored + {{ADDR_W{1'b0}}, rawq_head}) != FULL;
  assign rawq_push = rawq_in_valid & rawq_in_ready;
  assign rawq_pop = rawq_head & rawq_out_ready;
  assign rawq_read = (rawq_stored != {(ADDR_W + 1) {1'b0}}) & (~rawq_head | rawq_out_ready) &
      ~rawq_clear;
  assign rawq_hold = rawq_head & ~rawq_out_ready & ~rawq_clear;
  assign rawq_head_ptr = rawq_rd_ptr - 1'b1;

  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rawq_wr_ptr <= {ADDR_W{1'b0}};
      rawq_rd_ptr <= {ADDR_W{1'b0}};
      rawq_stored <= {(ADDR_W + 1) {1'b0}};
      rawq_head   <= 1'b0;
    end else if (rawq_clear) begin
      rawq_wr_ptr <= {ADDR_W{1'b0}};
      rawq_rd_ptr <= {ADDR_W{1'b0}};
      rawq_stored <= {(ADDR_W + 1) {1'b0}};
      rawq_head   <= 1'b0;
    end else begin
      if (rawq_push) begin
        rawq_wr_ptr <= rawq_wr_ptr + 1'b1;
      end
      if (rawq_read) begin
        rawq_rd_ptr <= rawq_rd_ptr + 1'b1;
      end
      rawq_stored <= rawq_stored + {{ADDR_W{1'b0}}, rawq_push} - {{ADDR_W{1'b0}}, rawq_read};
      rawq_head   <= rawq_read | (rawq_head & ~rawq_pop);
    end
  end

  cd_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (512),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (lclk),
      .wr_en  (rawq_push),
      .wr_addr(rawq_wr_ptr),
      .wr_data(rawq_in_data),
      .rd_en  (rawq_read | rawq_hold),
      .rd_addr(rawq_hold ? rawq_head_ptr : rawq_rd_ptr),
      .rd_data(rawq_out_data)
  );

  assign rawq_out_valid = rawq_head;
  assign rawq_busy = rawq_head | (rawq_stored != {(ADDR_W + 1) {1'b0}});

endmodule
