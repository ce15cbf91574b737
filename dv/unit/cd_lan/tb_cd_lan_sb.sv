// One direction of the sideband as seen by cd_trn: one message in flight,
// delivered about 2,000 cycles after it is taken, next one taken after the ACK

module tb_cd_lan_sb #(
    parameter int DELIVER_CYCLES = 2000,
    parameter int BUSY_CYCLES    = 3700,
    parameter int JITTER         = 200
) (
    input  logic        lclk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic [53:0] in_msg,
    output logic        in_ready,
    output logic        out_valid,
    output logic [53:0] out_msg,
    input  logic        out_ready
);

  longint cycle;
  longint busy_until;
  logic [53:0] msg_q[$];
  longint due_q[$];

  assign in_ready  = rst_n && (cycle >= busy_until);
  assign out_valid = (due_q.size() > 0) && (due_q[0] <= cycle);
  assign out_msg   = (msg_q.size() > 0) ? msg_q[0] : '0;

  always @(posedge lclk) begin
    cycle <= cycle + 1;
    if (in_valid && in_ready) begin
      msg_q.push_back(in_msg);
      due_q.push_back(cycle + longint'(DELIVER_CYCLES + $urandom_range(JITTER)));
      busy_until <= cycle + longint'(BUSY_CYCLES + $urandom_range(JITTER));
    end
    if (out_valid && out_ready) begin
      void'(msg_q.pop_front());
      void'(due_q.pop_front());
    end
  end

  // Partner reset: the sideband flushes and tells the far side LINK_DOWN
  task automatic link_down(input int delay);
    msg_q.delete();
    due_q.delete();
    msg_q.push_back({6'h07, 48'h0});
    due_q.push_back(cycle + longint'(delay));
  endtask

  initial begin
    cycle = 0;
    busy_until = 0;
  end

endmodule
