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
  localparam integer LAST_INDEX = CD_NUM_CLASSES - 1;
  localparam [CD_CLASS_W-1:0] LAST_CLASS = LAST_INDEX[CD_CLASS_W-1:0];

  reg     [CD_CLASS_W-1:0] wrr_owner;
  reg     [  WEIGHT_W-1:0] wrr_left;

  reg                      wrr_stay;
  reg     [CD_CLASS_W-1:0] wrr_scan;
  reg                      wrr_found;
  reg     [  WEIGHT_W-1:0] wrr_weight;
  wire    [  WEIGHT_W-1:0] wrr_owner_weight;
  integer                  step;

  // Pick the winner
  always @(*) begin
    wrr_stay      = pck_wrr_req[wrr_owner] && (wrr_left != {WEIGHT_W{1'b0}});
    pck_wrr_class = wrr_owner;
    wrr_found     = wrr_stay;
    wrr_scan      = wrr_owner;
    for (step = 1; step <= CD_NUM_CLASSES; step = step + 1) begin
      wrr_scan = (wrr_scan == LAST_CLASS) ? {CD_CLASS_W{1'b0}} : wrr_scan + 1'b1;
      if (!wrr_found && pck_wrr_req[wrr_scan]) begin
        wrr_found     = 1'b1;
        pck_wrr_class = wrr_scan;
      end
    end
    pck_wrr_grant = {CD_NUM_CLASSES{1'b0}};
    if (wrr_found) begin
      pck_wrr_grant[pck_wrr_class] = 1'b1;
    end
    wrr_weight = cfg_wrr[pck_wrr_class*WEIGHT_W+:WEIGHT_W];
  end

  assign pck_wrr_left = (wrr_left != {WEIGHT_W{1'b0}});
  assign wrr_owner_weight = cfg_wrr[wrr_owner*WEIGHT_W+:WEIGHT_W];

  // Owner and messages left
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wrr_owner <= LAST_CLASS;
      wrr_left  <= {WEIGHT_W{1'b0}};
    end else if (pck_wrr_flush) begin
      wrr_owner <= LAST_CLASS;
      wrr_left  <= {WEIGHT_W{1'b0}};
    end else if (pck_wrr_take && wrr_found) begin
      wrr_owner <= pck_wrr_class;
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
