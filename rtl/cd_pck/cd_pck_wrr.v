// Weighted round robin over the five message classes. The class that won last
// keeps the grant while it is requesting and has messages left of its weight,
// otherwise the first requester after it in class order wins and reloads its
// weight. A weight counts messages, and a weight of zero counts as one. A
// keep is a message that the owner starts beside the last beat of its previous
// one, which the packer allows only where the owner would win again.

module cd_pck_wrr (
    lclk,
    lrst_n,
    pck_wrr_flush,
    cfg_wrr,
    pck_wrr_req,
    pck_wrr_take,
    pck_wrr_keep,
    pck_wrr_grant,
    pck_wrr_class,
    pck_wrr_left
);

  `include "cd_msg_defs.vh"

  input wire lclk;
  input wire lrst_n;
  input wire pck_wrr_flush;
  input wire [CD_NUM_CLASSES*4-1:0] cfg_wrr;
  input wire [CD_NUM_CLASSES-1:0] pck_wrr_req;
  input wire pck_wrr_take;
  input wire pck_wrr_keep;
  output reg [CD_NUM_CLASSES-1:0] pck_wrr_grant;
  output reg [CD_CLASS_W-1:0] pck_wrr_class;
  output wire pck_wrr_left;

  localparam integer WEIGHT_W = 4;
  localparam integer NC = CD_NUM_CLASSES;
  localparam [NC-1:0] LAST_HOT = {1'b1, {(NC - 1) {1'b0}}};

  // Owner as a one-hot vector and the classes after it in class order, both
  // registered, so the pick is two short priority chains off the requests
  reg     [      NC-1:0] wrr_owner_hot;
  reg     [      NC-1:0] wrr_after;
  reg     [WEIGHT_W-1:0] wrr_left;

  wire                   wrr_stay;
  wire    [      NC-1:0] wrr_later;
  wire    [      NC-1:0] wrr_first_later;
  wire    [      NC-1:0] wrr_first_any;
  wire                   wrr_found;
  reg     [WEIGHT_W-1:0] wrr_weight;
  reg     [WEIGHT_W-1:0] wrr_owner_weight;
  reg     [      NC-1:0] wrr_after_next;
  integer                cls;
  integer                low;

  // Pick the winner
  assign pck_wrr_left = (wrr_left != {WEIGHT_W{1'b0}});
  assign wrr_stay = ((pck_wrr_req & wrr_owner_hot) != {NC{1'b0}}) && pck_wrr_left;
  assign wrr_later = pck_wrr_req & wrr_after;
  assign wrr_first_later = wrr_later & ~(wrr_later - 1'b1);
  assign wrr_first_any = pck_wrr_req & ~(pck_wrr_req - 1'b1);
  assign wrr_found = (pck_wrr_req != {NC{1'b0}});

  always @(*) begin
    if (wrr_stay) begin
      pck_wrr_grant = wrr_owner_hot;
    end else if (wrr_later != {NC{1'b0}}) begin
      pck_wrr_grant = wrr_first_later;
    end else begin
      pck_wrr_grant = wrr_first_any;
    end
    pck_wrr_class = {CD_CLASS_W{1'b0}};
    wrr_weight = {WEIGHT_W{1'b0}};
    wrr_owner_weight = {WEIGHT_W{1'b0}};
    for (cls = 0; cls < NC; cls = cls + 1) begin
      if (pck_wrr_grant[cls]) begin
        pck_wrr_class = cls[CD_CLASS_W-1:0];
        wrr_weight = cfg_wrr[cls*WEIGHT_W+:WEIGHT_W];
      end
      if (wrr_owner_hot[cls]) begin
        wrr_owner_weight = cfg_wrr[cls*WEIGHT_W+:WEIGHT_W];
      end
    end
    for (cls = 0; cls < NC; cls = cls + 1) begin
      wrr_after_next[cls] = 1'b0;
      for (low = 0; low < cls; low = low + 1) begin
        wrr_after_next[cls] = wrr_after_next[cls] | pck_wrr_grant[low];
      end
    end
  end

  // Owner and messages left
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wrr_owner_hot <= LAST_HOT;
      wrr_after     <= {NC{1'b0}};
      wrr_left      <= {WEIGHT_W{1'b0}};
    end else if (pck_wrr_flush) begin
      wrr_owner_hot <= LAST_HOT;
      wrr_after     <= {NC{1'b0}};
      wrr_left      <= {WEIGHT_W{1'b0}};
    end else if (pck_wrr_take && wrr_found) begin
      wrr_owner_hot <= pck_wrr_grant;
      wrr_after     <= wrr_after_next;
      if (wrr_stay) begin
        wrr_left <= wrr_left - 1'b1;
      end else if (wrr_weight == {WEIGHT_W{1'b0}}) begin
        wrr_left <= {WEIGHT_W{1'b0}};
      end else begin
        wrr_left <= wrr_weight - 1'b1;
      end
    end else if (pck_wrr_keep) begin
      if (pck_wrr_left) begin
        wrr_left <= wrr_left - 1'b1;
      end else if (wrr_owner_weight == {WEIGHT_W{1'b0}}) begin
        wrr_left <= {WEIGHT_W{1'b0}};
      end else begin
        wrr_left <= wrr_owner_weight - 1'b1;
      end
    end
  end

endmodule
