// Tag allocator with per-ID linked lists of outstanding tags.
// The lowest tag that is not busy is handed out. The head and tail of each ID
// sit in RAMs, and a push or a head lookup is finished the cycle after its
// request, so the oldest tag of an ID is found by one table read and never by
// search.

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
    input  wire             idl_look,
    input  wire             idl_pop,
    input  wire [ ID_W-1:0] idl_look_id,
    output wire [TAG_W-1:0] idl_look_tag,
    output wire [ TAGS-1:0] idl_tag_busy,
    output wire             idl_any,
    output wire             idl_settled
);

  localparam integer IDS = 1 << ID_W;

  // Per-ID and per-tag state in flops
  reg     [  IDS-1:0] idl_nonempty;
  reg     [  IDS-1:0] idl_head_popped;
  reg     [TAG_W-1:0] idl_next            [0:TAGS-1];
  reg     [ TAGS-1:0] idl_has_next;
  reg     [ TAGS-1:0] idl_busy;

  // Requests one cycle on
  reg                 idl_push_s1;
  reg     [ ID_W-1:0] idl_push_id_s1;
  reg     [TAG_W-1:0] idl_push_tag_s1;
  reg                 idl_pop_s1;
  reg     [ ID_W-1:0] idl_look_id_s1;

  // Head writes of the cycle before, which the RAM read missed
  reg                 idl_fwd_push_s2;
  reg     [ ID_W-1:0] idl_fwd_push_id_s2;
  reg     [TAG_W-1:0] idl_fwd_push_tag_s2;
  reg                 idl_fwd_pop_s2;
  reg     [ ID_W-1:0] idl_fwd_pop_id_s2;
  reg     [TAG_W-1:0] idl_fwd_pop_tag_s2;

  wire    [TAG_W-1:0] idl_old_tail;
  wire    [TAG_W-1:0] idl_head_push_rd;
  wire    [TAG_W-1:0] idl_head_pop_rd;
  wire    [TAG_W-1:0] idl_head_push_now;
  wire    [TAG_W-1:0] idl_head_pop_now;
  wire    [TAG_W-1:0] idl_pop_tag;
  wire    [TAG_W-1:0] idl_pop_next;
  wire                idl_pop_last;
  wire                idl_same_id;
  wire                idl_link;
  wire                idl_head_set;
  wire                idl_head_move;

  // Allocation
  reg     [TAG_W-1:0] idl_low_free;
  integer             tag_index;

  always @(*) begin
    idl_low_free = {TAG_W{1'b0}};
    for (tag_index = TAGS - 1; tag_index >= 0; tag_index = tag_index - 1) begin
      if (!idl_busy[tag_index]) begin
        idl_low_free = tag_index[TAG_W-1:0];
      end
    end
  end

  assign idl_alloc_ok  = !(&idl_busy);
  assign idl_alloc_tag = idl_low_free;

  // Tail table. The push writes its own tag and reads the old tail in the
  // same cycle, which the RAM returns as the word before the write.
  cd_ram_1r1w #(
      .DEPTH (IDS),
      .WIDTH (TAG_W),
      .ADDR_W(ID_W),
      .MACRO (1)
  ) u_tail (
      .clk    (clk),
      .wr_en  (idl_push),
      .wr_addr(idl_push_id),
      .wr_data(idl_alloc_tag),
      .rd_en  (idl_push),
      .rd_addr(idl_push_id),
      .rd_data(idl_old_tail)
  );

  // Head tables. A push into an empty list and a pop can set two heads in one
  // cycle, so each has a table of its own, and a flag per ID tells which
  // table holds the head.
  cd_ram_1r1w #(
      .DEPTH (IDS),
      .WIDTH (TAG_W),
      .ADDR_W(ID_W),
      .MACRO (1)
  ) u_head_push (
      .clk    (clk),
      .wr_en  (idl_head_set),
      .wr_addr(idl_push_id_s1),
      .wr_data(idl_push_tag_s1),
      .rd_en  (idl_look),
      .rd_addr(idl_look_id),
      .rd_data(idl_head_push_rd)
  );

  cd_ram_1r1w #(
      .DEPTH (IDS),
      .WIDTH (TAG_W),
      .ADDR_W(ID_W),
      .MACRO (1)
  ) u_head_pop (
      .clk    (clk),
      .wr_en  (idl_head_move),
      .wr_addr(idl_look_id_s1),
      .wr_data(idl_pop_next),
      .rd_en  (idl_look),
      .rd_addr(idl_look_id),
      .rd_data(idl_head_pop_rd)
  );

  // Head of the looked-up ID
  assign idl_head_push_now = (idl_fwd_push_s2 && idl_fwd_push_id_s2 == idl_look_id_s1) ?
      idl_fwd_push_tag_s2 : idl_head_push_rd;
  assign idl_head_pop_now = (idl_fwd_pop_s2 && idl_fwd_pop_id_s2 == idl_look_id_s1) ?
      idl_fwd_pop_tag_s2 : idl_head_pop_rd;
  assign idl_look_tag = idl_head_popped[idl_look_id_s1] ? idl_head_pop_now : idl_head_push_now;

  // List updates. A pop of the last tag and a push of the same ID in one
  // cycle leave the list with the pushed tag alone.
  assign idl_pop_tag = idl_look_tag;
  assign idl_pop_next = idl_next[idl_pop_tag];
  assign idl_pop_last = !idl_has_next[idl_pop_tag];
  assign idl_same_id = idl_pop_s1 && idl_push_s1 && (idl_push_id_s1 == idl_look_id_s1);
  assign idl_link = idl_push_s1 && idl_nonempty[idl_push_id_s1] && !(idl_same_id && idl_pop_last);
  assign idl_head_set = idl_push_s1 && !idl_link;
  assign idl_head_move = idl_pop_s1 && !idl_pop_last;

  always @(posedge clk) begin
    if (idl_link) begin
      idl_next[idl_old_tail] <= idl_push_tag_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idl_push_s1         <= 1'b0;
      idl_push_id_s1      <= {ID_W{1'b0}};
      idl_push_tag_s1     <= {TAG_W{1'b0}};
      idl_pop_s1          <= 1'b0;
      idl_look_id_s1      <= {ID_W{1'b0}};
      idl_fwd_push_s2     <= 1'b0;
      idl_fwd_push_id_s2  <= {ID_W{1'b0}};
      idl_fwd_push_tag_s2 <= {TAG_W{1'b0}};
      idl_fwd_pop_s2      <= 1'b0;
      idl_fwd_pop_id_s2   <= {ID_W{1'b0}};
      idl_fwd_pop_tag_s2  <= {TAG_W{1'b0}};
    end else begin
      idl_push_s1         <= idl_push;
      idl_push_id_s1      <= idl_push_id;
      idl_push_tag_s1     <= idl_alloc_tag;
      idl_pop_s1          <= idl_pop;
      idl_look_id_s1      <= idl_look_id;
      idl_fwd_push_s2     <= idl_head_set;
      idl_fwd_push_id_s2  <= idl_push_id_s1;
      idl_fwd_push_tag_s2 <= idl_push_tag_s1;
      idl_fwd_pop_s2      <= idl_head_move;
      idl_fwd_pop_id_s2   <= idl_look_id_s1;
      idl_fwd_pop_tag_s2  <= idl_pop_next;
    end
  end

  // Occupancy and head flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idl_nonempty    <= {IDS{1'b0}};
      idl_head_popped <= {IDS{1'b0}};
      idl_has_next    <= {TAGS{1'b0}};
      idl_busy        <= {TAGS{1'b0}};
    end else begin
      if (idl_pop_s1) begin
        if (idl_pop_last) begin
          idl_nonempty[idl_look_id_s1] <= 1'b0;
        end else begin
          idl_head_popped[idl_look_id_s1] <= 1'b1;
        end
        idl_busy[idl_pop_tag] <= 1'b0;
      end
      if (idl_push_s1) begin
        idl_nonempty[idl_push_id_s1]  <= 1'b1;
        idl_has_next[idl_push_tag_s1] <= 1'b0;
      end
      if (idl_head_set) begin
        idl_head_popped[idl_push_id_s1] <= 1'b0;
      end
      if (idl_link) begin
        idl_has_next[idl_old_tail] <= 1'b1;
      end
      if (idl_push) begin
        idl_busy[idl_alloc_tag] <= 1'b1;
      end
    end
  end

  assign idl_tag_busy = idl_busy;
  assign idl_any      = |idl_busy;
  assign idl_settled  = !idl_pop_s1;

endmodule
