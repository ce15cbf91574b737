// Random test of cd_axm_xmon against a reservation model that walks every beat

module tb_xmon (
    input  logic clk,
    input  logic run,
    input  int   cycles,
    output logic done,
    output int   errors
);

  // Set by declaration, so the caller never sees a random start value
  bit finished = 1'b0;
  int error_count = 0;

  assign done   = finished;
  assign errors = error_count;

  logic        rst_n = 1'b0;
  logic        clear = 1'b0;
  logic        set = 1'b0;
  logic [ 7:0] set_id = '0;
  logic [47:0] set_addr = '0;
  logic [ 7:0] set_len = '0;
  logic [ 2:0] set_size = '0;
  logic [ 1:0] set_burst = '0;
  logic [ 7:0] wr_id = '0;
  logic [47:0] wr_addr = '0;
  logic [ 7:0] wr_len = '0;
  logic [ 2:0] wr_size = '0;
  logic [ 1:0] wr_burst = '0;
  logic        wr_pass;
  logic        touch = 1'b0;

  cd_axm_xmon u_xmon (
      .lclk        (clk),
      .lrst_n      (rst_n),
      .xm_clear    (clear),
      .xm_set      (set),
      .xm_set_id   (set_id),
      .xm_set_addr (set_addr),
      .xm_set_len  (set_len),
      .xm_set_size (set_size),
      .xm_set_burst(set_burst),
      .xm_wr_id    (wr_id),
      .xm_wr_addr  (wr_addr),
      .xm_wr_len   (wr_len),
      .xm_wr_size  (wr_size),
      .xm_wr_burst (wr_burst),
      .xm_wr_pass  (wr_pass),
      .xm_touch    (touch)
  );

  typedef struct {
    int      id;
    longint  page;
    int      lo;
    int      hi;
  } resv_t;

  typedef struct {
    logic [7:0]  id;
    logic [47:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } burst_t;

  // Oldest reservation first
  resv_t table_q[$];

  // Lowest and highest 64-byte line of every byte the burst transfers
  function automatic resv_t lines_of(burst_t b);
    resv_t  r;
    longint bytes = longint'(1) << b.size;
    longint aligned = b.addr & ~(bytes - 1);
    longint total = bytes * (b.len + 1);
    longint lower = b.addr & ~(total - 1);
    longint first;
    longint last;
    longint lo = -1;
    longint hi = -1;
    for (int beat = 0; beat <= b.len; beat++) begin
      case (b.burst)
        2'b00: begin
          first = b.addr;
          last  = aligned + bytes - 1;
        end
        2'b01: begin
          first = (beat == 0) ? b.addr : aligned + beat * bytes;
          last  = aligned + beat * bytes + bytes - 1;
        end
        default: begin
          first = lower + ((b.addr - lower + beat * bytes) % total);
          last  = first + bytes - 1;
        end
      endcase
      if (lo < 0 || (first >> 6) < lo) lo = first >> 6;
      if (hi < 0 || (last >> 6) > hi) hi = last >> 6;
    end
    r.id   = b.id;
    r.page = b.addr >> 12;
    r.lo   = int'(lo % 64);
    r.hi   = int'(hi % 64);
    return r;
  endfunction

  function automatic bit model_pass(burst_t b);
    resv_t w = lines_of(b);
    foreach (table_q[i])
      if (table_q[i].id == w.id && table_q[i].page == w.page && table_q[i].lo <= w.lo &&
          w.hi <= table_q[i].hi)
        return 1'b1;
    return 1'b0;
  endfunction

  // Legal bursts inside one 4 KiB page, on a few lines so that they collide
  function automatic burst_t random_burst(int ids);
    burst_t b;
    int     beats;
    b.id    = 8'($urandom_range(ids - 1) * 17);
    b.size  = 3'($urandom_range(6));
    b.burst = 2'($urandom_range(2));
    if (b.burst == 2'b10) begin
      beats = 2 << $urandom_range(3);
    end else begin
      beats = $urandom_range(1, 4);
    end
    b.len = 8'(beats - 1);
    b.addr = 48'($urandom_range(1)) << 12;
    b.addr[11:0] = 12'($urandom_range(0, 511));
    if (b.burst == 2'b10) b.addr[11:0] = b.addr[11:0] & ~12'((1 << b.size) - 1);
    return b;
  endfunction

  int sets = 0;
  int passes = 0;
  int fails = 0;
  int evictions = 0;
  int reuses = 0;
  int clears = 0;

  // Blocks in here have static variables, so each is assigned before use
  initial begin
    burst_t rd;
    burst_t wr;
    resv_t  pick;
    resv_t  fresh;
    resv_t  written;
    bit     expect_pass;
    bit     found;
    bit     keep;
    wait (run);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      int ids;
      @(negedge clk);

      // Few IDs in some stretches and more than eight in others
      ids = ((n / 3000) % 2 == 0) ? 6 : 12;
      rd  = random_burst(ids);
      wr  = random_burst(ids);
      if ($urandom_range(99) < 50 && table_q.size() != 0) begin
        // Often write exactly inside a live reservation
        pick     = table_q[$urandom_range(table_q.size() - 1)];
        wr.id    = 8'(pick.id);
        wr.addr  = {pick.page[35:0], 12'(pick.lo * 64)};
        wr.size  = 3'd6;
        wr.burst = 2'b01;
        wr.len   = 8'($urandom_range(0, pick.hi - pick.lo));
      end
      clear    = ($urandom_range(999) < 2);
      set      = ($urandom_range(99) < 30);
      touch    = ($urandom_range(99) < 30);
      set_id   = rd.id;
      set_addr = rd.addr;
      set_len  = rd.len;
      set_size = rd.size;
      set_burst = rd.burst;
      wr_id    = wr.id;
      wr_addr  = wr.addr;
      wr_len   = wr.len;
      wr_size  = wr.size;
      wr_burst = wr.burst;

      #0.5;
      expect_pass = model_pass(wr);
      if (wr_pass !== expect_pass) begin
        error_count++;
        if (error_count < 10)
          $display("ERROR xmon cycle %0d: ID %0d write at %h len %0d size %0d burst %0d %s, expected %s",
                   n, wr.id, wr.addr, wr.len, wr.size, wr.burst, wr_pass ? "passes" : "fails",
                   expect_pass ? "pass" : "fail");
      end
      if (touch) begin
        if (expect_pass) passes++;
        else fails++;
      end

      // Update: a set goes in first, then the write clears the older entries
      if (clear) begin
        table_q.delete();
        clears++;
      end else begin
        keep = 1'b0;
        if (set) begin
          found = 1'b0;
          fresh = lines_of(rd);
          foreach (table_q[i]) begin
            if (table_q[i].id == fresh.id) begin
              table_q.delete(i);
              found = 1'b1;
              reuses++;
              break;
            end
          end
          if (!found && table_q.size() == 8) begin
            void'(table_q.pop_front());
            evictions++;
          end
          sets++;
          keep = 1'b1;
        end
        if (touch) begin
          written = lines_of(wr);
          for (int i = table_q.size() - 1; i >= 0; i--)
            if (table_q[i].page == written.page && table_q[i].lo <= written.hi &&
                written.lo <= table_q[i].hi)
              table_q.delete(i);
        end
        if (keep) table_q.push_back(fresh);
      end
    end
    @(negedge clk);
    set   = 1'b0;
    touch = 1'b0;
    clear = 1'b0;
    $display("xmon: %0d reservations, %0d reused by their ID, %0d oldest replaced, %0d clears, %0d writes passed, %0d failed",
             sets, reuses, evictions, clears, passes, fails);
    if (reuses == 0 || evictions == 0 || clears == 0 || passes == 0 || fails == 0) begin
      $display("ERROR xmon: a case was never exercised");
      error_count++;
    end
    finished = 1'b1;
  end

endmodule
