// AXI4 manager on a die's subordinate port, pipelined on all five channels

module tb_axi_mgr (
    input  logic         lclk,
    output logic [  7:0] awid,
    output logic [ 47:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic         awlock,
    output logic [  3:0] awcache,
    output logic [  2:0] awprot,
    output logic [  3:0] awqos,
    output logic [  3:0] awregion,
    output logic [  7:0] awuser,
    output logic         awvalid,
    input  logic         awready,
    output logic [511:0] wdata,
    output logic [ 63:0] wstrb,
    output logic         wlast,
    output logic [  7:0] wuser,
    output logic         wvalid,
    input  logic         wready,
    input  logic [  7:0] bid,
    input  logic [  1:0] bresp,
    input  logic [  7:0] buser,
    input  logic         bvalid,
    output logic         bready,
    output logic [  7:0] arid,
    output logic [ 47:0] araddr,
    output logic [  7:0] arlen,
    output logic [  2:0] arsize,
    output logic [  1:0] arburst,
    output logic         arlock,
    output logic [  3:0] arcache,
    output logic [  2:0] arprot,
    output logic [  3:0] arqos,
    output logic [  3:0] arregion,
    output logic [  7:0] aruser,
    output logic         arvalid,
    input  logic         arready,
    input  logic [  7:0] rid,
    input  logic [511:0] rdata,
    input  logic [  1:0] rresp,
    input  logic         rlast,
    input  logic [  7:0] ruser,
    input  logic         rvalid,
    output logic         rready
);

  import tb_pkg::*;

  // Knobs
  bit enable = 1;
  int valid_gap_pct = 0;
  int bready_pct = 100;
  int rready_pct = 100;
  bit hold_bready = 0;
  bit hold_rready = 0;
  bit hold_aw = 0;
  bit hold_w = 0;
  int partial_strobe_pct = 0;
  int wuser_change_pct = 0;
  bit lock_next = 0;

  // Progress
  int unsigned writes_queued = 0;
  int unsigned writes_done = 0;
  int unsigned reads_queued = 0;
  int unsigned reads_done = 0;
  int unsigned r_beats = 0;
  int unsigned b_errors = 0;
  int unsigned r_errors = 0;
  longint unsigned last_ar_cycle = 0;
  longint unsigned last_b_cycle = 0;
  longint unsigned last_r_cycle = 0;

  axi_req_t aw_queue[$];
  axi_w_t w_queue[$];
  axi_req_t ar_queue[$];
  longint unsigned cycle = 0;

  function automatic axi_req_t make_request(logic [7:0] id, logic [47:0] address, int len, int size,
                                            logic [1:0] burst);
    axi_req_t request;
    request.id = id;
    request.addr = address;
    request.len = 8'(len);
    request.size = 3'(size);
    request.burst = burst;
    request.lock = lock_next;
    request.cache = 4'($urandom);
    request.prot = 3'($urandom);
    request.qos = 4'($urandom);
    request.region = 4'($urandom);
    request.user = 8'($urandom);
    return request;
  endfunction

  // Queue one write burst with random data; returns at once
  task automatic axi_write(input logic [7:0] id, input logic [47:0] address, input int len,
                           input int size, input logic [1:0] burst);
    axi_req_t request = make_request(id, address, len, size, burst);
    logic [7:0] user = 8'($urandom);
    aw_queue.push_back(request);
    for (int n = 0; n <= len; n++) begin
      axi_w_t beat;
      logic [63:0] lanes = beat_lanes(request, n);
      beat.data = random_beat();
      beat.strb = lanes;
      if (chance(partial_strobe_pct)) beat.strb = lanes & {$urandom, $urandom};
      beat.last = n == len;
      if (n > 0 && chance(wuser_change_pct)) user = 8'($urandom);
      beat.user = user;
      w_queue.push_back(beat);
    end
    writes_queued++;
  endtask

  task automatic axi_read(input logic [7:0] id, input logic [47:0] address, input int len,
                          input int size, input logic [1:0] burst);
    ar_queue.push_back(make_request(id, address, len, size, burst));
    reads_queued++;
  endtask

  function automatic bit idle();
    return writes_done == writes_queued && reads_done == reads_queued;
  endfunction

  // The manager shares the link domain's reset: queued and outstanding work is dropped
  function automatic void reset();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    writes_done = writes_queued;
    reads_done = reads_queued;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
  endfunction

  task automatic wait_idle(input longint max_cycles, output bit ok);
    longint unsigned start = cycle;
    while (!idle() && cycle - start < max_cycles) @(posedge lclk);
    ok = idle();
  endtask

  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awregion, awuser} = '0;
    {wdata, wstrb, wlast, wuser} = '0;
    {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arregion, aruser} = '0;
  end

  // Sample at the edge, drive a little after it
  initial begin
    forever begin
      bit aw_done;
      bit w_done;
      bit ar_done;
      @(posedge lclk);
      cycle++;
      aw_done = awvalid && awready === 1'b1;
      w_done  = wvalid && wready === 1'b1;
      ar_done = arvalid && arready === 1'b1;
      if (ar_done) last_ar_cycle = cycle;
      // Power-on reset reaches the ports through a synchronizer, so as in the
      // top-level reset check, responses count from the fourth cycle
      if (cycle >= 4 && bvalid === 1'b1 && bready) begin
        writes_done++;
        last_b_cycle = cycle;
        if (bresp != RESP_OKAY) b_errors++;
      end
      if (cycle >= 4 && rvalid === 1'b1 && rready) begin
        r_beats++;
        last_r_cycle = cycle;
        if (rresp != RESP_OKAY) r_errors++;
        if (rlast) reads_done++;
      end
      #0.2;

      if (aw_done) void'(aw_queue.pop_front());
      if (!awvalid || aw_done) begin
        if (enable && !hold_aw && aw_queue.size() > 0 && !chance(valid_gap_pct)) begin
          {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awregion, awuser} =
              aw_queue[0];
          awvalid = 1'b1;
        end else awvalid = 1'b0;
      end

      if (w_done) void'(w_queue.pop_front());
      if (!wvalid || w_done) begin
        if (enable && !hold_w && w_queue.size() > 0 && !chance(valid_gap_pct)) begin
          {wdata, wstrb, wlast, wuser} = w_queue[0];
          wvalid = 1'b1;
        end else wvalid = 1'b0;
      end

      if (ar_done) void'(ar_queue.pop_front());
      if (!arvalid || ar_done) begin
        if (enable && ar_queue.size() > 0 && !chance(valid_gap_pct)) begin
          {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arregion, aruser} =
              ar_queue[0];
          arvalid = 1'b1;
        end else arvalid = 1'b0;
      end

      bready = !hold_bready && chance(bready_pct);
      rready = !hold_rready && chance(rready_pct);
    end
  end

endmodule
