// Tag allocator with per-ID linked lists of outstanding tags.
// Tags come from a fresh counter after reset and from a free FIFO once every
// tag has been used. Each ID keeps a head, a tail and a next pointer per tag,
// so the oldest tag of an ID is found by one table read and never by search.

module cd_axs_idlist #(
    parameter integer TAGS  = 128,
    parameter integer TAG_W = 7,
    parameter integer ID_W  = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    output wire             idl_alloc_ok,
    output wire [TAG_W-1:0] idl_alloc_tag,
    input  wire             idl_push,
    input  wire [ ID_W-1:0] idl_push_id,
    input  wire             idl_pop,
    input  wire [ ID_W-1:0] idl_pop_id,
    input  wire [ ID_W-1:0] idl_look_id,
    output wire [TAG_W-1:0] idl_look_tag,
    output wire             idl_look_valid,
    output wire [ TAGS-1:0] idl_tag_busy,
    output wire             idl_any
);

  localparam integer IDS = 1 << ID_W;
  localparam integer FRESH_W = TAG_W + 1;
  localparam [FRESH_W-1:0] FRESH_END = TAGS[FRESH_W-1:0];

  reg  [         TAG_W-1:0] idl_head          [ 0:IDS-1];
  reg  [         TAG_W-1:0] idl_tail          [ 0:IDS-1];
  reg  [           IDS-1:0] idl_nonempty;
  reg  [         TAG_W-1:0] idl_next          [0:TAGS-1];
  reg  [          TAGS-1:0] idl_busy;
  reg  [       FRESH_W-1:0] idl_fresh;

  wire                      idl_fresh_left;
  wire                      idl_free_valid;
  wire [         TAG_W-1:0] idl_free_tag;
  wire                      idl_free_unused;
  wire [         TAG_W-1:0] idl_pop_tag;
  wire                      idl_pop_single;
  wire                      idl_same_id;

  wire [$clog2(TAGS+1)-1:0] free_count_unused;
  // Allocation
  assign idl_fresh_left = (idl_fresh != FRESH_END);
  assign idl_alloc_ok   = idl_fresh_left | idl_free_valid;
  assign idl_alloc_tag  = idl_fresh_left ? idl_fresh[TAG_W-1:0] : idl_free_tag;

  cd_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (idl_pop),
      .in_ready (idl_free_unused),
      .in_data  (idl_pop_tag),
      .out_valid(idl_free_valid),
      .out_ready(idl_push & ~idl_fresh_left),
      .out_data (idl_free_tag),
      .count    (free_count_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idl_fresh <= {FRESH_W{1'b0}};
    end else if (idl_push && idl_fresh_left) begin
      idl_fresh <= idl_fresh + 1'b1;
    end
  end

  // Lookups
  assign idl_pop_tag    = idl_head[idl_pop_id];
  assign idl_pop_single = (idl_head[idl_pop_id] == idl_tail[idl_pop_id]);
  assign idl_same_id    = idl_push & idl_pop & (idl_push_id == idl_pop_id);
  assign idl_look_tag   = idl_head[idl_look_id];
  assign idl_look_valid = idl_nonempty[idl_look_id];
  assign idl_tag_busy   = idl_busy;
  assign idl_any        = |idl_busy;

  // List pointers
  always @(posedge clk) begin
    if (idl_push) begin
      if (idl_nonempty[idl_push_id] && !(idl_same_id && idl_pop_single)) begin
        idl_next[idl_tail[idl_push_id]] <= idl_alloc_tag;
      end else begin
        idl_head[idl_push_id] <= idl_alloc_tag;
      end
      idl_tail[idl_push_id] <= idl_alloc_tag;
    end
    if (idl_pop && !idl_pop_single && !(idl_same_id && idl_pop_single)) begin
      idl_head[idl_pop_id] <= idl_next[idl_pop_tag];
    end
  end

  // Occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idl_nonempty <= {IDS{1'b0}};
      idl_busy     <= {TAGS{1'b0}};
    end else begin
      if (idl_pop) begin
        if (idl_pop_single) begin
          idl_nonempty[idl_pop_id] <= 1'b0;
        end
        idl_busy[idl_pop_tag] <= 1'b0;
      end
      if (idl_push) begin
        idl_nonempty[idl_push_id] <= 1'b1;
        idl_busy[idl_alloc_tag]   <= 1'b1;
      end
    end
  end

endmodule
