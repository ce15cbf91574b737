// Sideband serializer. A frame goes out most significant bit first at aclk/4,
// with the clock wire low for two aclk cycles and high for two for every bit,
// and the data wire changing only as the clock falls. After each frame, and
// after reset, both wires stay low for the quiet time before the next frame.

module cd_sbd_tx (
    input  wire        aclk,
    input  wire        arst_n,
    input  wire        tx_valid,
    output wire        tx_ready,
    input  wire [63:0] tx_frame,
    output wire        sb_tx_clk,
    output wire        sb_tx_data
);

  `include "cd_msg_defs.vh"

  localparam integer QUIET_CYCLES = CD_SB_QUIET_BITS * CD_SB_DIV;
  localparam integer QUIET_W = 8;
  localparam [5:0] LAST_BIT = 6'd63;
  localparam [1:0] PHASE_RISE = 2'd1;
  localparam [1:0] PHASE_LAST = 2'd3;

  reg                sbd_tx_busy;
  reg  [        1:0] sbd_tx_phase;
  reg  [        5:0] sbd_tx_count;
  reg  [       62:0] sbd_tx_shift;
  reg  [QUIET_W-1:0] sbd_tx_quiet;
  reg                sbd_tx_clk_q;
  reg                sbd_tx_data_q;
  wire               sbd_tx_load;
  wire               sbd_tx_quiet_done;

  assign sbd_tx_quiet_done = (sbd_tx_quiet == QUIET_CYCLES[QUIET_W-1:0]);
  assign tx_ready          = ~sbd_tx_busy & sbd_tx_quiet_done;
  assign sbd_tx_load       = tx_valid & tx_ready;
  assign sb_tx_clk         = sbd_tx_clk_q;
  assign sb_tx_data        = sbd_tx_data_q;

  // Bit sequencing
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      sbd_tx_busy  <= 1'b0;
      sbd_tx_phase <= 2'd0;
      sbd_tx_count <= 6'd0;
      sbd_tx_shift <= 63'd0;
      sbd_tx_quiet <= {QUIET_W{1'b0}};
    end else if (sbd_tx_load) begin
      sbd_tx_busy  <= 1'b1;
      sbd_tx_phase <= 2'd0;
      sbd_tx_count <= 6'd0;
      sbd_tx_shift <= tx_frame[62:0];
      sbd_tx_quiet <= {QUIET_W{1'b0}};
    end else if (sbd_tx_busy) begin
      sbd_tx_phase <= sbd_tx_phase + 2'd1;
      if (sbd_tx_phase == PHASE_LAST) begin
        sbd_tx_shift <= {sbd_tx_shift[61:0], 1'b0};
        sbd_tx_count <= sbd_tx_count + 6'd1;
        if (sbd_tx_count == LAST_BIT) begin
          sbd_tx_busy <= 1'b0;
        end
      end
    end else if (!sbd_tx_quiet_done) begin
      sbd_tx_quiet <= sbd_tx_quiet + 1'b1;
    end
  end

  // Wire drivers, straight from flops so the clock wire never glitches
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      sbd_tx_clk_q  <= 1'b0;
      sbd_tx_data_q <= 1'b0;
    end else if (sbd_tx_load) begin
      sbd_tx_clk_q  <= 1'b0;
      sbd_tx_data_q <= tx_frame[63];
    end else if (sbd_tx_busy) begin
      sbd_tx_clk_q <= (sbd_tx_phase == PHASE_RISE) | (sbd_tx_phase == 2'd2);
      if (sbd_tx_phase == PHASE_LAST) begin
        sbd_tx_data_q <= (sbd_tx_count != LAST_BIT) & sbd_tx_shift[62];
      end
    end else begin
      sbd_tx_clk_q  <= 1'b0;
      sbd_tx_data_q <= 1'b0;
    end
  end

endmodule
