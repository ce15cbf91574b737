// Q-Channel responder on aclk. Until SLEEP and OFF exist, every request is
// denied: QDENY rises while QREQn is low and falls once QREQn is high again,
// with QACCEPTn held high throughout.

module cd_pwr_qch (
    input  wire aclk,
    input  wire arst_n,
    input  wire qreqn,
    output wire qacceptn,
    output wire qdeny,
    output wire qactive
);

  wire qch_req_n_s;
  reg  qch_deny_q;

  cd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .clk  (aclk),
      .rst_n(arst_n),
      .d    (qreqn),
      .q    (qch_req_n_s)
  );

  always @(posedge aclk or negedge arst_n) begin
    if (!arst_n) begin
      qch_deny_q <= 1'b0;
    end else begin
      qch_deny_q <= ~qch_req_n_s;
    end
  end

  assign qacceptn = 1'b1;
  assign qdeny    = qch_deny_q;
  assign qactive  = 1'b0;

endmodule
