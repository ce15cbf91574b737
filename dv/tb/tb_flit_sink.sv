// Raw flit sink

module tb_flit_sink (
    input  logic         lclk,
    input  logic [511:0] data,
    input  logic         last,
    input  logic         valid,
    output logic         ready
);

  import tb_pkg::*;

  int ready_pct = 100;
  int unsigned beats = 0;

  initial ready = 1'b0;

  initial begin
    forever begin
      @(posedge lclk);
      if (valid === 1'b1 && ready) beats++;
      #0.2;
      ready = chance(ready_pct);
    end
  end

endmodule
