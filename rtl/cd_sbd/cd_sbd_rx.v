// Sideband receiver. Both wires are synchronised into aclk, every rising edge
// of the incoming clock shifts in one data bit, and the 64th bit completes a
// frame. A clock that stays quiet for more than eight bit times inside a frame
// throws the partial frame away.

module cd_sbd_rx (
    input  wire        aclk,
    input  wire        arst_n,
    input  wire        sb_rx_clk,
    input  wire        sb_rx_data,
    output wire        rx_valid,
    output wire [63:0] rx_frame,
    output wire        rx_abort
);

  `include "cd_msg_defs.vh"

  localparam integer ABORT_CYCLES = 8 * CD_SB_DIV;
  localparam integer GAP_W = 6;
  localparam [5:0] LAST_BIT = 6'd63;

  wire [      1:0] sbd_rx_wires;
  wire             sbd_rx_clk_s;
  wire             sbd_rx_data_s;
  reg              sbd_rx_clk_prev;
  wire             sbd_rx_rise;
  reg  [      5:0] sbd_rx_count;
  reg              sbd_rx_in_frame;
  reg  [     62:0] sbd_rx_shift;
  reg  [GAP_W-1:0] sbd_rx_gap;
  reg              sbd_rx_valid_q;
  reg  [     63:0] sbd_rx_frame_q;
  reg              sbd_rx_abort_q;
  wire             sbd_rx_gap_over;

  cd_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_wire_sync (
      .clk  (aclk),
      .rst_n(arst_n),
      .d    ({sb_rx_clk, sb_rx_data}),
      .q    (sbd_rx_wires)
  );

  assign sbd_rx_clk_s    = sbd_rx_wires[1];
  assign sbd_rx_data_s   = sbd_rx_wires[0];
  assign sbd_rx_rise     = sbd_rx_clk_s & ~sbd_rx_clk_prev;
  assign sbd_rx_gap_over = (sbd_rx_gap > ABORT_CYCLES[GAP_W-1:0]);

  assign rx_valid        = sbd_rx_valid_q;
  assign rx_frame        = sbd_rx_frame_q;
  assign rx_abort        = sbd_rx_abort_q;

  // Bit capture and framing
  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      sbd_rx_clk_prev <= 1'b0;
      sbd_rx_count    <= 6'd0;
      sbd_rx_in_frame <= 1'b0;
      sbd_rx_shift    <= 63'd0;
      sbd_rx_gap      <= {GAP_W{1'b0}};
      sbd_rx_valid_q  <= 1'b0;
      sbd_rx_frame_q  <= 64'd0;
      sbd_rx_abort_q  <= 1'b0;
    end else begin
      sbd_rx_clk_prev <= sbd_rx_clk_s;
      sbd_rx_valid_q  <= 1'b0;
      sbd_rx_abort_q  <= 1'b0;

      if (sbd_rx_rise) begin
        sbd_rx_gap   <= {GAP_W{1'b0}};
        sbd_rx_shift <= {sbd_rx_shift[61:0], sbd_rx_data_s};
        if (sbd_rx_count == LAST_BIT) begin
          sbd_rx_count    <= 6'd0;
          sbd_rx_in_frame <= 1'b0;
          sbd_rx_valid_q  <= 1'b1;
          sbd_rx_frame_q  <= {sbd_rx_shift, sbd_rx_data_s};
        end else begin
          sbd_rx_count    <= sbd_rx_count + 6'd1;
          sbd_rx_in_frame <= 1'b1;
        end
      end else if (sbd_rx_in_frame) begin
        if (sbd_rx_gap_over) begin
          sbd_rx_count    <= 6'd0;
          sbd_rx_in_frame <= 1'b0;
          sbd_rx_abort_q  <= 1'b1;
        end else begin
          sbd_rx_gap <= sbd_rx_gap + 1'b1;
        end
      end
    end
  end

endmodule
