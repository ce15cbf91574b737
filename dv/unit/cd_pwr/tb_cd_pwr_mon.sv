// STANDBY and residency checks for one die, from its cd_pwr ports

module tb_cd_pwr_mon #(
    parameter int LANES = 18,
    parameter string NAME = "A"
) (
    input  logic               lclk,
    input  logic               aclk,
    input  logic               lrst_n,
    input  logic               arst_n,
    input  logic               sleep_tx_off,
    input  logic               pwr_core_clk_en,
    input  logic               link_pwr_en,
    input  logic               pwr_rtx_tx_on,
    input  logic               pwr_tx_clk_en,
    input  logic               may_sleep,
    input  logic [       15:0] cfg_idle_timer,
    input  logic [2*LANES-1:0] phy_pwr_req,
    input  logic [2*LANES-1:0] phy_pwr_ack,
    input  logic [  LANES-1:0] phy_pll_lock,
    input  logic [  LANES-1:0] lane_en,
    input  logic               wake_valid,
    input  logic [       15:0] wake_lat,
    input  logic [        1:0] pstate,
    output int                 errors
);

  localparam int WAKE_TARGET = 16;
  localparam int PSTATE_SETTLE = 6;

  int idle_run;
  int limit;
  bit late_reported;
  bit prev_tx_on;
  bit prev_clk_en;
  bit waking;
  bit woke_from_off;
  int wake_start;
  int phy_wait;
  int expect_lat;
  int report_due;
  int cycle;
  bit lanes_p0;
  bit lanes_req_p0;
  bit lanes_p1;

  int standby_cycles;
  int active_cycles;
  int wakes;
  int wake_max;
  int wake_sum;

  initial begin
    errors = 0;
    standby_cycles = 0;
    active_cycles = 0;
    wakes = 0;
    wake_max = 0;
    wake_sum = 0;
    report_due = -1;
  end

  always_comb begin
    limit = (cfg_idle_timer < 16'd8) ? 8 : int'(cfg_idle_timer);
    lanes_p0 = 1'b1;
    lanes_req_p0 = 1'b1;
    lanes_p1 = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (lane_en[l]) begin
        if (phy_pwr_ack[2*l+:2] != 2'd0 || !phy_pll_lock[l]) lanes_p0 = 1'b0;
        if (phy_pwr_req[2*l+:2] != 2'd0) lanes_req_p0 = 1'b0;
      end
      if (phy_pwr_req[2*l+:2] != 2'd1) lanes_p1 = 1'b0;
    end
  end

  always @(posedge lclk) begin
    cycle++;
    if (!lrst_n || !pwr_core_clk_en) begin
      idle_run = 0;
      waking = 1'b0;
      late_reported = 1'b0;
      report_due = -1;
      prev_tx_on = 1'b1;
      prev_clk_en = 1'b1;
    end else begin
      if (pwr_tx_clk_en) active_cycles++;
      else standby_cycles++;

      // Entry only after the idle time, and not much later
      if (prev_tx_on && !pwr_rtx_tx_on && !sleep_tx_off) begin
        if (idle_run < limit) begin
          $display("ERROR %s STANDBY after %0d idle cycles, idle time %0d", NAME, idle_run, limit);
          errors++;
        end
      end
      if (pwr_rtx_tx_on && !sleep_tx_off && idle_run > limit + 4 && !late_reported) begin
        $display("ERROR %s still on after %0d idle cycles, idle time %0d at %0t", NAME, idle_run,
                 limit, $time);
        errors++;
        late_reported = 1'b1;
      end
      // The idle time runs only while the transmitter is on
      if (may_sleep && pwr_rtx_tx_on) idle_run++;
      else begin
        idle_run = 0;
        late_reported = 1'b0;
      end

      // The clock stops only after the transmitter, and the lanes follow
      if (prev_clk_en && !pwr_tx_clk_en && prev_tx_on) begin
        $display("ERROR %s transmit clock gated with the transmitter on", NAME);
        errors++;
      end
      if (!pwr_tx_clk_en && !prev_clk_en && !lanes_p1 && !sleep_tx_off) begin
        $display("ERROR %s lanes not in P1 in STANDBY", NAME);
        errors++;
      end

      // Wake: count the cycles from the cause to the transmitter on, less
      // those in which the PHY had the P0 request and had not answered
      if (!pwr_rtx_tx_on && !sleep_tx_off && !may_sleep && !waking) begin
        waking = 1'b1;
        woke_from_off = !pwr_tx_clk_en;
        wake_start = cycle;
        phy_wait = 0;
      end
      if (waking && !pwr_rtx_tx_on && lanes_req_p0 && !lanes_p0) phy_wait++;
      if (!prev_tx_on && pwr_rtx_tx_on) begin
        if (!lanes_p0) begin
          $display("ERROR %s transmitter on before every lane is in P0", NAME);
          errors++;
        end
        if (waking && woke_from_off) begin
          expect_lat = cycle - wake_start - phy_wait;
          report_due = cycle + 3;
        end
        waking = 1'b0;
      end
      if (wake_valid) begin
        if (report_due < 0) begin
          $display("ERROR %s wake reported without a wake from STANDBY", NAME);
          errors++;
        end else begin
          wakes++;
          wake_sum += int'(wake_lat);
          if (int'(wake_lat) > wake_max) wake_max = int'(wake_lat);
          if (int'(wake_lat) > expect_lat + 1 || int'(wake_lat) + 1 < expect_lat) begin
            $display("ERROR %s wake latency %0d reported, %0d measured", NAME, wake_lat,
                     expect_lat);
            errors++;
          end
          if (int'(wake_lat) > WAKE_TARGET) begin
            $display("ERROR %s wake latency %0d beyond the %0d-cycle target", NAME, wake_lat,
                     WAKE_TARGET);
            errors++;
          end
        end
        report_due = -1;
      end else if (report_due >= 0 && cycle > report_due) begin
        $display("ERROR %s wake from STANDBY not reported", NAME);
        errors++;
        report_due = -1;
      end
      prev_tx_on  = pwr_rtx_tx_on;
      prev_clk_en = pwr_tx_clk_en;
    end
  end

  // SLEEP and OFF stop the link clock only once every lane acknowledges P2 or P3
  bit core_en_d = 1'b1;
  always @(posedge lclk) begin
    if (lrst_n && core_en_d && !pwr_core_clk_en) begin
      for (int l = 0; l < LANES; l++) begin
        if (!phy_pwr_req[2*l+1] || phy_pwr_ack[2*l+:2] != phy_pwr_req[2*l+:2]) begin
          $display("ERROR %0t %s link clock stopped with lane %0d at P%0d, requested P%0d", $time,
                   NAME, l, phy_pwr_ack[2*l+:2], phy_pwr_req[2*l+:2]);
          errors++;
          break;
        end
      end
    end
    core_en_d = pwr_core_clk_en;
  end

  // Residency: once the link domain has held a state for a few aclk cycles
  // the reported state must match
  logic [1:0] seen_state;
  bit seen_known;
  int seen_run;
  logic [1:0] last_state;
  bit last_known;
  logic [1:0] lclk_state;
  bit lclk_known;
  int lclk_changes = 0;
  int changes_seen = 0;

  always_comb begin
    seen_known = 1'b1;
    if (!link_pwr_en) seen_state = 2'd3;
    else if (!pwr_core_clk_en) seen_state = 2'd2;
    else if (!pwr_tx_clk_en) seen_state = 2'd1;
    else if (pwr_rtx_tx_on) seen_state = 2'd0;
    else begin
      seen_state = 2'd0;
      seen_known = 1'b0;
    end
  end

  // A STANDBY of a few lclk cycles can fall between two aclk samples, and
  // its report still follows, so every lclk change restarts the count
  always @(posedge lclk) begin
    if (seen_known != lclk_known || seen_state != lclk_state) lclk_changes++;
    lclk_state = seen_state;
    lclk_known = seen_known;
  end

  always @(posedge aclk) begin
    if (!arst_n) begin
      seen_run = 0;
    end else begin
      if (seen_known && last_known && seen_state == last_state && lclk_changes == changes_seen)
        seen_run++;
      else seen_run = 0;
      changes_seen = lclk_changes;
      last_state = seen_state;
      last_known = seen_known;
      if (seen_run >= PSTATE_SETTLE && (lrst_n || !link_pwr_en) && pstate != seen_state) begin
        $display("ERROR %0t %s reported power state %0d, link domain in %0d", $time, NAME, pstate,
                 seen_state);
        errors++;
        seen_run = 0;
      end
    end
  end

endmodule
