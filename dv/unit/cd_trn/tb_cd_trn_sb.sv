// One direction of the sideband: messages delivered in order after a random delay

module tb_cd_trn_sb #(
    parameter int DELIVER_MIN = 150,
    parameter int DELIVER_MAX = 600
) (
    input  logic        lclk,
    input  logic        in_valid,
    input  logic [53:0] in_msg,
    output logic        in_ready,
    output logic        out_valid,
    output logic [53:0] out_msg,
    input  logic        out_ready
);

  longint cycle = 0;
  longint last_due = 0;
  logic [53:0] msg_q[$];
  longint due_q[$];

  // Outage: while lost is set no frame arrives, and cd_sbd keeps retrying
  // them. A step end voids the training frames still waiting, as cd_sbd does.
  bit lost = 1'b0;
  int fixed_delay = 0;

  assign in_ready  = 1'b1;
  assign out_valid = !lost && (due_q.size() > 0) && (due_q[0] <= cycle);
  assign out_msg   = (msg_q.size() > 0) ? msg_q[0] : '0;

  always @(posedge lclk) begin
    longint due;
    cycle <= cycle + 1;
    if (in_valid && in_ready) begin
      if (lost && (in_msg[53:48] == 6'h06 || in_msg[53:48] == 6'h07)) begin
        for (int i = msg_q.size() - 1; i >= 0; i--) begin
          if (msg_q[i][53:48] == 6'h03 || msg_q[i][53:48] == 6'h05) begin
            msg_q.delete(i);
            due_q.delete(i);
          end
        end
      end
      due = cycle + longint'(fixed_delay > 0 ? fixed_delay :
                             $urandom_range(DELIVER_MAX, DELIVER_MIN));
      if (due <= last_due) due = last_due + 1;
      last_due = due;
      msg_q.push_back(in_msg);
      due_q.push_back(due);
    end
    if (out_valid && out_ready) begin
      void'(msg_q.pop_front());
      void'(due_q.pop_front());
    end
  end

  // cd_sbd's notice of an ACK, in line behind what is already on its way
  task automatic notice(input logic [53:0] msg, input int delay);
    longint due = cycle + longint'(delay);
    if (due <= last_due) due = last_due + 1;
    last_due = due;
    msg_q.push_back(msg);
    due_q.push_back(due);
  endtask

  // A die reset restarts the sideband, which drops what is in flight and
  // reports LINK_DOWN to the far side
  task automatic link_down(input int delay);
    msg_q.delete();
    due_q.delete();
    last_due = cycle + longint'(delay);
    msg_q.push_back({6'h07, 48'h0});
    due_q.push_back(last_due);
  endtask

endmodule
