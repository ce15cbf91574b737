// AXI4-Stream sink

module tb_axis_sink (
    input  logic         lclk,
    input  logic [511:0] tdata,
    input  logic [ 63:0] tkeep,
    input  logic         tlast,
    input  logic [  7:0] tid,
    input  logic [  7:0] tdest,
    input  logic [  7:0] tuser,
    input  logic         tvalid,
    output logic         tready
);

  import tb_pkg::*;

  int tready_pct = 100;
  bit hold = 0;

  int unsigned beats = 0;
  int unsigned packets = 0;
  longint unsigned bytes = 0;
  longint unsigned first_cycle = 0;
  longint unsigned last_cycle = 0;
  longint unsigned cycle = 0;

  initial tready = 1'b0;

  initial begin
    forever begin
      @(posedge lclk);
      cycle++;
      // Skip the power-on window, in which a die whose reset net starts low offers random valids
      if (tvalid === 1'b1 && tready && cycle >= 4) begin
        if (beats == 0) first_cycle = cycle;
        beats++;
        bytes += $countones(tkeep);
        if (tlast) packets++;
        last_cycle = cycle;
      end
      #0.2;
      tready = !hold && chance(tready_pct);
    end
  end

endmodule
