// PHY lane power model of one die

module tb_phy_pwr (
    input  logic        lclk,
    input  logic [35:0] pwr_req,
    output logic [35:0] pwr_ack,
    output logic [17:0] pll_lock
);

  localparam int LANES = 18;

  // Transition times in lclk cycles, set from plusargs by tb_top
  int wake_cycles = 32;
  int idle_cycles = 4;
  int lock_cycles = 300;
  int down_cycles = 8;

  string name = "phy";
  bit trace = 0;
  logic [1:0] target[LANES];
  int timer[LANES];

  initial begin
    trace = $test$plusargs("PHY_TRACE");
    pwr_ack = {LANES{2'd3}};
    pll_lock = '0;
    for (int l = 0; l < LANES; l++) begin
      target[l] = 2'd3;
      timer[l]  = 0;
    end
  end

  function automatic int transition_time(logic [1:0] from, logic [1:0] to);
    if (from >= 2'd2 && to <= 2'd1) return lock_cycles;
    if (from == 2'd1 && to == 2'd0) return wake_cycles;
    if (from == 2'd0 && to == 2'd1) return idle_cycles;
    return down_cycles;
  endfunction

  always @(posedge lclk) begin
    for (int l = 0; l < LANES; l++) begin
      logic [1:0] request;
      request = pwr_req[2*l+:2];
      if ($isunknown(request)) request = 2'd3;

      // A changed request restarts the transition from the state reached
      if (request != target[l]) begin
        target[l] <= request;
        timer[l]  <= transition_time(pwr_ack[2*l+:2], request);
      end else if (pwr_ack[2*l+:2] != target[l]) begin
        if (timer[l] > 1) timer[l] <= timer[l] - 1;
        else begin
          pwr_ack[2*l+:2] <= target[l];
          if (trace && l == 0)
            $display("NOTE  %s lane 0 reaches P%0d at %0t", name, target[l], $time);
        end
      end

      pll_lock[l] <= pwr_ack[2*l+:2] <= 2'd1;
    end
  end

endmodule
