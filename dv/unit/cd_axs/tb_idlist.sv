// Random test of cd_axs_idlist against per-ID queues, with few tags and IDs

module tb_idlist #(
    parameter int TAGS  = 16,
    parameter int TAG_W = 4,
    parameter int ID_W  = 3
) (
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

  localparam int IDS = 1 << ID_W;

  logic             rst_n = 1'b0;
  logic             alloc_ok;
  logic [TAG_W-1:0] alloc_tag;
  logic             push = 1'b0;
  logic [ ID_W-1:0] push_id = '0;
  logic             look = 1'b0;
  logic             pop = 1'b0;
  logic [ ID_W-1:0] look_id = '0;
  logic [TAG_W-1:0] look_tag;
  logic [ TAGS-1:0] tag_busy;
  logic             any;
  logic             settled;

  cd_axs_idlist #(
      .TAGS (TAGS),
      .TAG_W(TAG_W),
      .ID_W (ID_W)
  ) u_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .idl_alloc_ok (alloc_ok),
      .idl_alloc_tag(alloc_tag),
      .idl_push     (push),
      .idl_push_id  (push_id),
      .idl_look     (look),
      .idl_pop      (pop),
      .idl_look_id  (look_id),
      .idl_look_tag (look_tag),
      .idl_tag_busy (tag_busy),
      .idl_any      (any),
      .idl_settled  (settled)
  );

  // Hazards seen, so a run that misses them can be told apart
  int push_forwards = 0;
  int pop_forwards = 0;
  int last_pop_races = 0;

  always @(posedge clk) begin
    if (u_list.idl_pop_s1 && u_list.idl_fwd_push_s2 &&
        u_list.idl_fwd_push_id_s2 == u_list.idl_look_id_s1)
      push_forwards++;
    if (u_list.idl_pop_s1 && u_list.idl_fwd_pop_s2 &&
        u_list.idl_fwd_pop_id_s2 == u_list.idl_look_id_s1)
      pop_forwards++;
    if (u_list.idl_same_id && u_list.idl_pop_last) last_pop_races++;
  end

  // Tags per ID in push order. A tag pushed this cycle can be looked up from
  // the next cycle on, as the R or B of a read or write never comes sooner.
  int visible[IDS][$];
  int pushed [IDS][$];

  initial begin
    int expect_tag;
    bit check;
    int looks;
    int pops;
    looks  = 0;
    pops   = 0;
    check  = 1'b0;
    wait (run);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      int id_range;
      int id;
      @(negedge clk);
      if (check && look_tag !== expect_tag[TAG_W-1:0]) begin
        error_count++;
        if (error_count < 10)
          $display("ERROR idlist cycle %0d: head tag %0d, expected %0d", n, look_tag, expect_tag);
      end
      check = 1'b0;
      for (int i = 0; i < IDS; i++) while (pushed[i].size() != 0) visible[i].push_back(pushed[i].pop_front());

      // Two IDs in alternate stretches, so lists empty and refill often
      id_range = ((n / 5000) % 2 == 1) ? 2 : IDS;
      push = alloc_ok && ($urandom_range(99) < 50);
      push_id = ID_W'($urandom_range(id_range - 1));
      look = 1'b0;
      pop = 1'b0;
      id = $urandom_range(IDS - 1);
      if (visible[id].size() != 0 && $urandom_range(99) < 70) begin
        look = 1'b1;
        look_id = ID_W'(id);
        expect_tag = visible[id][0];
        check = 1'b1;
        looks++;
        if ($urandom_range(99) < 60) begin
          pop = 1'b1;
          void'(visible[id].pop_front());
          pops++;
        end
      end
      if (push) begin
        if (tag_busy[alloc_tag]) begin
          error_count++;
          $display("ERROR idlist cycle %0d: busy tag %0d allocated", n, alloc_tag);
        end
        pushed[push_id].push_back(int'(alloc_tag));
      end
    end
    @(negedge clk);
    push = 1'b0;
    look = 1'b0;
    pop  = 1'b0;
    $display("idlist: %0d lookups, %0d pops, forwarded heads %0d after a push and %0d after a pop, %0d last-tag races",
             looks, pops, push_forwards, pop_forwards, last_pop_races);
    if (push_forwards == 0 || pop_forwards == 0 || last_pop_races == 0) begin
      $display("ERROR idlist: a hazard was never exercised");
      error_count++;
    end
    finished = 1'b1;
  end

endmodule
