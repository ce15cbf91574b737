// Q-Channel controller

module tb_qch (
    input  logic aclk,
    input  logic arst_n,
    output logic qreqn,
    input  logic qacceptn,
    input  logic qdeny,
    input  logic qactive
);

  import tb_pkg::*;

  string name = "qch";
  int unsigned accepts = 0;
  int unsigned denies = 0;

  // Times of the last request and of the answers to it
  realtime request_time = 0.0;
  realtime accept_time = 0.0;
  realtime deny_time = 0.0;

  initial qreqn = 1'b1;

  always @(negedge qreqn) request_time = $realtime;
  always @(negedge qacceptn) accept_time = $realtime;
  always @(posedge qdeny) deny_time = $realtime;

  // Returns 1 when accepted, 0 when denied or timed out
  task automatic request(input int max_cycles, output bit accepted);
    int waited = 0;
    accepted = 0;
    @(posedge aclk);
    qreqn <= 1'b0;
    @(posedge aclk);
    while (qacceptn !== 1'b0 && qdeny !== 1'b1 && waited < max_cycles) begin
      waited++;
      @(posedge aclk);
    end
    if (qacceptn === 1'b0) begin
      accepted = 1;
      accepts++;
    end else if (qdeny === 1'b1) begin
      denies++;
    end else begin
      tb_error($sformatf("%s no QACCEPTn or QDENY within %0d aclk cycles", name, max_cycles));
    end
  endtask

  // Raise QREQn and wait for the device to leave the handshake
  task automatic withdraw(input int max_cycles);
    int waited = 0;
    @(posedge aclk);
    qreqn <= 1'b1;
    @(posedge aclk);
    while ((qacceptn !== 1'b1 || qdeny !== 1'b0) && waited < max_cycles) begin
      waited++;
      @(posedge aclk);
    end
    if (waited >= max_cycles) tb_error($sformatf("%s did not leave the handshake", name));
  endtask

  // Protocol rules at the device side
  always @(posedge aclk) begin
    if (arst_n === 1'b1) begin
      if (qacceptn === 1'b0 && qdeny === 1'b1)
        tb_error($sformatf("%s QACCEPTn and QDENY asserted together", name));
      if (qreqn === 1'b1 && qacceptn === 1'b0 && $past(qreqn) === 1'b1 && $past(qacceptn) === 1'b1)
        tb_error($sformatf("%s QACCEPTn fell without a request", name));
    end
  end

endmodule
