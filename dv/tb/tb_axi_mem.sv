// Memory subordinate behind a die's AXI4 manager port

module tb_axi_mem (
    input  logic         lclk,
    input  logic [  7:0] awid,
    input  logic [ 47:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awlock,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic [  3:0] awqos,
    input  logic [  3:0] awregion,
    input  logic [  7:0] awuser,
    input  logic         awvalid,
    output logic         awready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    input  logic [  7:0] wuser,
    input  logic         wvalid,
    output logic         wready,
    output logic [  7:0] bid,
    output logic [  1:0] bresp,
    output logic [  7:0] buser,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  7:0] arid,
    input  logic [ 47:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arlock,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic [  3:0] arqos,
    input  logic [  3:0] arregion,
    input  logic [  7:0] aruser,
    input  logic         arvalid,
    output logic         arready,
    output logic [  7:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic [  7:0] ruser,
    output logic         rvalid,
    input  logic         rready
);

  import tb_pkg::*;

  string name = "mem";

  // Knobs: ready chances, gaps and latencies in lclk cycles
  int awready_pct = 100;
  int wready_pct = 100;
  int arready_pct = 100;
  int r_gap_pct = 0;
  int b_gap_pct = 0;
  int read_latency = 4;
  int write_latency = 2;
  bit ruser_per_beat = 0;

  // Progress
  int unsigned writes = 0;
  int unsigned reads = 0;
  int unsigned r_beats = 0;
  longint unsigned last_activity = 0;

  logic [7:0] memory[logic [47:0]];

  typedef struct {
    axi_req_t request;
    longint unsigned due;
  } pending_t;

  typedef struct {
    logic [7:0] id;
    longint unsigned due;
  } b_pending_t;

  axi_req_t write_queue[$];
  axi_w_t beat_queue[$];
  int write_beat = 0;
  b_pending_t b_queue[$];
  pending_t read_queue[$];
  int read_beat = 0;
  logic [7:0] read_user;
  longint unsigned cycle = 0;

  function automatic logic [7:0] read_byte(logic [47:0] address);
    return memory.exists(address) ? memory[address] : mem_init_byte(address);
  endfunction

  function automatic logic [511:0] read_line(logic [47:0] address);
    logic [511:0] line;
    logic [ 47:0] base = {address[47:6], 6'b0};
    for (int k = 0; k < 64; k++) line[8*k+:8] = read_byte(base + 48'(k));
    return line;
  endfunction

  // Match queued W beats to AWs in order and write the memory
  function automatic void retire_writes();
    while (write_queue.size() > 0 && beat_queue.size() > 0) begin
      axi_req_t request = write_queue[0];
      axi_w_t beat = beat_queue.pop_front();
      logic [47:0] base = {beat_addr(request, write_beat) [47:6], 6'b0};
      for (int k = 0; k < 64; k++) begin
        if (beat.strb[k]) memory[base+48'(k)] = beat.data[8*k+:8];
      end
      if (beat.last != (write_beat == request.len))
        tb_error($sformatf(
                 "%s WLAST %0d on beat %0d of a %0d-beat burst, id %0d",
                 name,
                 beat.last,
                 write_beat,
                 request.len + 1,
                 request.id
                 ));
      if (write_beat == request.len) begin
        b_pending_t response;
        response.id  = request.id;
        response.due = cycle + longint'(write_latency);
        b_queue.push_back(response);
        void'(write_queue.pop_front());
        write_beat = 0;
        writes++;
      end else write_beat++;
    end
  endfunction

  // The memory shares the link domain's reset and forgets every transaction
  function automatic void reset();
    write_queue.delete();
    beat_queue.delete();
    b_queue.delete();
    read_queue.delete();
    write_beat = 0;
    read_beat = 0;
    bvalid = 1'b0;
    rvalid = 1'b0;
  endfunction

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    arready = 1'b0;
    bvalid = 1'b0;
    rvalid = 1'b0;
    {bid, bresp, buser} = '0;
    {rid, rdata, rresp, rlast, ruser} = '0;
    read_user = '0;
  end

  initial begin
    forever begin
      bit b_done;
      bit r_done;
      @(posedge lclk);
      cycle++;
      if (awvalid === 1'b1 && awready) begin
        write_queue.push_back(
            {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awregion, awuser
            });
        last_activity = cycle;
      end
      if (wvalid === 1'b1 && wready) begin
        beat_queue.push_back({wdata, wstrb, wlast, wuser});
        last_activity = cycle;
      end
      if (arvalid === 1'b1 && arready) begin
        pending_t read;
        read.request = {
          arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arregion, aruser
        };
        read.due = cycle + longint'(read_latency);
        read_queue.push_back(read);
        last_activity = cycle;
      end
      b_done = bvalid && bready === 1'b1;
      r_done = rvalid && rready === 1'b1;
      retire_writes();
      #0.2;

      awready = chance(awready_pct);
      wready  = chance(wready_pct);
      arready = chance(arready_pct);

      // Write responses in completion order
      if (b_done) void'(b_queue.pop_front());
      if (!bvalid || b_done) begin
        if (b_queue.size() > 0 && b_queue[0].due <= cycle && !chance(b_gap_pct)) begin
          bid = b_queue[0].id;
          bresp = RESP_OKAY;
          buser = 8'($urandom);
          bvalid = 1'b1;
        end else bvalid = 1'b0;
      end

      // Read data, one burst after the other
      if (r_done) begin
        r_beats++;
        if (read_beat == read_queue[0].request.len) begin
          void'(read_queue.pop_front());
          read_beat = 0;
          reads++;
        end else read_beat++;
      end
      if (!rvalid || r_done) begin
        if (read_queue.size() > 0 && read_queue[0].due <= cycle && !chance(r_gap_pct)) begin
          axi_req_t request;
          request = read_queue[0].request;
          if (read_beat == 0 || ruser_per_beat) read_user = 8'($urandom);
          rid = request.id;
          rdata = read_line(beat_addr(request, read_beat));
          rresp = RESP_OKAY;
          rlast = read_beat == request.len;
          ruser = read_user;
          rvalid = 1'b1;
        end else rvalid = 1'b0;
      end
    end
  end

endmodule
