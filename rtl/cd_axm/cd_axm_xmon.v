// Exclusive access monitor. Each exclusive read leaves one reservation per ID
// as a page and a range of 64-byte lines. A new read of an ID reuses that ID's
// entry, a new ID takes a free entry, and only when all eight are live is the
// oldest replaced. Every write that is issued clears the reservations it
// overlaps, and an exclusive write passes only when its whole range lies
// inside a live reservation of its own ID.

module cd_axm_xmon (
    input  wire        lclk,
    input  wire        lrst_n,
    input  wire        xm_clear,
    input  wire        xm_set,
    input  wire [ 7:0] xm_set_id,
    input  wire [47:0] xm_set_addr,
    input  wire [ 7:0] xm_set_len,
    input  wire [ 2:0] xm_set_size,
    input  wire [ 1:0] xm_set_burst,
    input  wire [ 7:0] xm_wr_id,
    input  wire [47:0] xm_wr_addr,
    input  wire [ 7:0] xm_wr_len,
    input  wire [ 2:0] xm_wr_size,
    input  wire [ 1:0] xm_wr_burst,
    output wire        xm_wr_pass,
    input  wire        xm_touch
);

  localparam integer ENTRIES = 8;
  localparam integer PAGE_W = 36;
  localparam [1:0] BURST_FIXED = 2'b00;
  localparam [1:0] BURST_WRAP = 2'b10;

  reg     [ENTRIES-1:0] xm_valid;
  reg     [        7:0] xm_id        [0:ENTRIES-1];
  reg     [ PAGE_W-1:0] xm_page      [0:ENTRIES-1];
  reg     [        5:0] xm_lo        [0:ENTRIES-1];
  reg     [        5:0] xm_hi        [0:ENTRIES-1];
  reg     [ENTRIES*ENTRIES-1:0] xm_older;

  wire    [       11:0] xm_set_range;
  wire    [       11:0] xm_wr_range;
  wire    [        5:0] xm_wr_lo;
  wire    [        5:0] xm_wr_hi;
  wire    [ PAGE_W-1:0] xm_wr_page;
  reg     [ENTRIES-1:0] xm_hit;
  reg     [ENTRIES-1:0] xm_overlap;
  reg     [ENTRIES-1:0] xm_same_id;
  reg     [ENTRIES-1:0] xm_oldest;
  reg     [ENTRIES-1:0] xm_free;
  reg     [ENTRIES-1:0] xm_victim;
  reg     [        2:0] xm_victim_index;
  integer               entry_index;
  integer               other_index;

  // Line range {lo, hi} of a burst inside its 4 KiB page. Bursts never cross
  // a page, and an INCR range that would is clipped at the page end.
  function automatic [11:0] line_range;
    input [11:0] offset;
    input [7:0] len;
    input [2:0] size;
    input [1:0] burst;
    reg [15:0] bytes;
    reg [ 5:0] first;
    reg [15:0] base;
    reg [15:0] last;
    begin
      bytes = ({8'd0, len} + 16'd1) << size;
      first = offset[11:6];
      base  = {4'd0, offset} & ~((16'd1 << size) - 16'd1);
      if (burst == BURST_FIXED) begin
        bytes = 16'd1 << size;
      end else if (burst == BURST_WRAP) begin
        base  = {4'd0, offset} & ~(bytes - 16'd1);
        first = base[11:6];
      end
      last = base + bytes - 16'd1;
      if (last > 16'd4095) begin
        last = 16'd4095;
      end
      line_range = {first, last[11:6]};
    end
  endfunction

  assign xm_set_range = line_range(xm_set_addr[11:0], xm_set_len, xm_set_size, xm_set_burst);
  assign xm_wr_range  = line_range(xm_wr_addr[11:0], xm_wr_len, xm_wr_size, xm_wr_burst);
  assign xm_wr_lo     = xm_wr_range[11:6];
  assign xm_wr_hi     = xm_wr_range[5:0];
  assign xm_wr_page   = xm_wr_addr[47:12];

  // Compare against every entry
  always @(*) begin
    for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
      xm_overlap[entry_index] = xm_valid[entry_index] & (xm_page[entry_index] == xm_wr_page) &
          (xm_lo[entry_index] <= xm_wr_hi) & (xm_wr_lo <= xm_hi[entry_index]);
      xm_hit[entry_index] = xm_overlap[entry_index] & (xm_id[entry_index] == xm_wr_id) &
          (xm_lo[entry_index] <= xm_wr_lo) & (xm_wr_hi <= xm_hi[entry_index]);
      xm_same_id[entry_index] = xm_valid[entry_index] & (xm_id[entry_index] == xm_set_id);
    end
  end

  assign xm_wr_pass = |xm_hit;

  // Entry for a new reservation: the ID's own, else the lowest free one, else
  // the oldest. Entry i is older than entry j when xm_older[i*8+j] is set.
  always @(*) begin
    for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
      xm_oldest[entry_index] = 1'b1;
      for (other_index = 0; other_index < ENTRIES; other_index = other_index + 1) begin
        if (other_index != entry_index && !xm_older[entry_index*ENTRIES+other_index]) begin
          xm_oldest[entry_index] = 1'b0;
        end
      end
    end
    xm_free = ~xm_valid & ~(~xm_valid - {{(ENTRIES - 1) {1'b0}}, 1'b1});
    if (|xm_same_id) begin
      xm_victim = xm_same_id;
    end else if (|xm_free) begin
      xm_victim = xm_free;
    end else begin
      xm_victim = xm_oldest;
    end
    xm_victim_index = 3'd0;
    for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
      if (xm_victim[entry_index]) begin
        xm_victim_index = entry_index[2:0];
      end
    end
  end

  // Table update
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      xm_valid <= {ENTRIES{1'b0}};
      for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
        for (other_index = 0; other_index < ENTRIES; other_index = other_index + 1) begin
          xm_older[entry_index*ENTRIES+other_index] <= (entry_index < other_index);
        end
      end
    end else if (xm_clear) begin
      xm_valid <= {ENTRIES{1'b0}};
    end else begin
      if (xm_touch && !xm_set) begin
        xm_valid <= xm_valid & ~xm_overlap;
      end else if (xm_set && !xm_touch) begin
        xm_valid <= xm_valid | xm_victim;
      end else if (xm_set) begin
        xm_valid <= (xm_valid & ~xm_overlap) | xm_victim;
      end

      // The new reservation becomes the youngest
      if (xm_set) begin
        for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
          for (other_index = 0; other_index < ENTRIES; other_index = other_index + 1) begin
            if (xm_victim[entry_index] && other_index != entry_index) begin
              xm_older[entry_index*ENTRIES+other_index] <= 1'b0;
            end else if (xm_victim[other_index] && other_index != entry_index) begin
              xm_older[entry_index*ENTRIES+other_index] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always @(posedge lclk) begin
    if (xm_set) begin
      xm_id[xm_victim_index]   <= xm_set_id;
      xm_page[xm_victim_index] <= xm_set_addr[47:12];
      xm_lo[xm_victim_index]   <= xm_set_range[11:6];
      xm_hi[xm_victim_index]   <= xm_set_range[5:0];
    end
  end

endmodule
