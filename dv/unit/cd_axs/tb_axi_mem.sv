// Memory behind m_axi: per-ID ordered reads with beats of different IDs
// interleaved, writes applied beat by beat, random handshake stalls

module tb_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         xmon_en,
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
    input  logic         rready,
    output int           errors,
    output int           reads_done,
    output int           writes_done
);

  import tb_axi_pkg::*;

  typedef struct {
    logic [7:0]  id;
    logic [47:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    int          beat;
  } req_t;

  typedef struct {
    logic [7:0] id;
    logic [7:0] user;
    longint     due;
  } bq_t;

  logic   [511:0] mem_line    [LINES];
  req_t           rd_list     [    $];
  req_t           aw_list     [    $];
  bq_t            b_list      [    $];
  longint         cycle;
  int             pick;
  logic           wready_rand;

  assign wready = wready_rand && aw_list.size() > 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    for (int i = 0; i < LINES; i++) mem_line[i] = init_line(i);
    errors = 0;
    reads_done = 0;
    writes_done = 0;
  end

  // Address handshakes and field checks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      rd_list.delete();
      aw_list.delete();
      b_list.delete();
    end else begin
      arready <= ($urandom_range(99) < 70);
      awready <= ($urandom_range(99) < 70);
      if (arvalid && arready) begin
        req_t r;
        if (aruser !== ax_user(
                arid, araddr
            ) || arqos !== ax_qos(
                arid
            ) || arregion !== ax_region(
                araddr
            ) || arcache !== ax_cache(
                araddr
            ) || arprot !== ax_prot(
                araddr
            )) begin
          $display("ERROR mem: AR fields id %0h addr %0h not carried", arid, araddr);
          errors++;
        end
        if (xmon_en && arlock) begin
          $display("ERROR mem: exclusive read reached memory with the monitor on");
          errors++;
        end
        r.id = arid;
        r.addr = araddr;
        r.len = arlen;
        r.size = arsize;
        r.burst = arburst;
        r.beat = 0;
        rd_list.push_back(r);
      end
      if (awvalid && awready) begin
        req_t w;
        if (awuser !== ax_user(
                awid, awaddr
            ) || awqos !== ax_qos(
                awid
            ) || awregion !== ax_region(
                awaddr
            ) || awcache !== ax_cache(
                awaddr
            ) || awprot !== ax_prot(
                awaddr
            )) begin
          $display("ERROR mem: AW fields id %0h addr %0h not carried", awid, awaddr);
          errors++;
        end
        if (xmon_en && awlock) begin
          $display("ERROR mem: exclusive write reached memory with the monitor on");
          errors++;
        end
        w.id = awid;
        w.addr = awaddr;
        w.len = awlen;
        w.size = awsize;
        w.burst = awburst;
        w.beat = 0;
        aw_list.push_back(w);
      end
    end
  end

  // Write data, applied to the memory image beat by beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wready_rand <= 1'b0;
    end else begin
      wready_rand <= ($urandom_range(99) < 75);
      if (wvalid && wready) begin
        if (aw_list.size() == 0) begin
          $display("ERROR mem: W beat before its AW was taken");
          errors++;
        end else begin
          int          k;
          logic [47:0] a;
          k = aw_list[0].beat;
          a = beat_addr(aw_list[0].addr, aw_list[0].len, aw_list[0].size, aw_list[0].burst, k);
          for (int i = 0; i < 64; i++) begin
            if (wstrb[i]) mem_line[line_of(a)][8*i+:8] = wdata[8*i+:8];
          end
          if (wstrb != 0 && wuser !== w_user(aw_list[0].id, k)) begin
            $display("ERROR mem: WUSER %0h on beat %0d of id %0h", wuser, k, aw_list[0].id);
            errors++;
          end
          if (wlast !== (k == aw_list[0].len)) begin
            $display("ERROR mem: WLAST %0b on beat %0d of len %0d", wlast, k, aw_list[0].len);
            errors++;
          end
          if (k == aw_list[0].len) begin
            bq_t b;
            b.id   = aw_list[0].id;
            b.user = b_user(aw_list[0].id);
            b.due  = cycle + $urandom_range(20);
            b_list.push_back(b);
            void'(aw_list.pop_front());
            writes_done++;
          end else begin
            aw_list[0].beat = k + 1;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      bid    <= '0;
      bresp  <= '0;
      buser  <= '0;
    end else begin
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_list.size() > 0 && b_list[0].due <= cycle && $urandom_range(
              99
          ) < 70) begin
        bvalid <= 1'b1;
        bid    <= b_list[0].id;
        bresp  <= 2'b00;
        buser  <= b_list[0].user;
        void'(b_list.pop_front());
      end
    end
  end

  // Read data; any ID whose oldest read is among the first few may go next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      rid    <= '0;
      rdata  <= '0;
      rresp  <= '0;
      rlast  <= 1'b0;
      ruser  <= '0;
    end else begin
      if (rvalid && rready) rvalid <= 1'b0;
      if ((!rvalid || rready) && rd_list.size() > 0 && $urandom_range(99) < 80) begin
        int          n;
        int          k;
        logic [47:0] a;
        logic        older;
        n = (rd_list.size() < 4) ? rd_list.size() : 4;
        pick = $urandom_range(n - 1);
        older = 1'b0;
        for (int i = 0; i < pick; i++) begin
          if (rd_list[i].id == rd_list[pick].id) older = 1'b1;
        end
        if (older) pick = 0;
        k = rd_list[pick].beat;
        a = beat_addr(rd_list[pick].addr, rd_list[pick].len, rd_list[pick].size,
                      rd_list[pick].burst, k);
        rvalid <= 1'b1;
        rid    <= rd_list[pick].id;
        rdata  <= mem_line[line_of(a)];
        rresp  <= 2'b00;
        ruser  <= r_user(rd_list[pick].id, k);
        rlast  <= (k == rd_list[pick].len);
        if (k == rd_list[pick].len) begin
          rd_list.delete(pick);
          reads_done++;
        end else begin
          rd_list[pick].beat = k + 1;
        end
      end
    end
  end

endmodule
