// Raw flit reference model for one direction: whole flits once and in order

module tb_flit_ref (
    input logic         lclk,
    input logic [511:0] src_data,
    input logic         src_valid,
    input logic         src_ready,
    input logic [511:0] dst_data,
    input logic         dst_last,
    input logic         dst_valid,
    input logic         dst_ready
);

  import tb_pkg::*;

  string name = "flit";
  bit allow_loss = 0;

  int unsigned flits_checked = 0;
  int unsigned flits_dropped = 0;

  logic [511:0] expected[$];
  longint unsigned sent_cycle[$];
  longint unsigned forgive_before = 0;
  longint unsigned cycle = 0;
  int dst_beat = 0;
  int src_beat = 0;

  // A flit cut by link loss is dropped whole, so realign on the flit that does arrive
  function automatic void dst_event();
    if (expected.size() == 0) begin
      tb_error($sformatf("%s unexpected raw flit beat", name));
      return;
    end
    if ((allow_loss || forgive_before > 0) && dst_beat == 0) begin
      while (expected.size() >= 4 && expected[0] != dst_data &&
             (allow_loss || sent_cycle[0] < forgive_before)) begin
        for (int b = 0; b < 4; b++) begin
          void'(expected.pop_front());
          void'(sent_cycle.pop_front());
        end
        flits_dropped++;
      end
    end
    if (expected[0] != dst_data)
      tb_error($sformatf("%s beat %0d of flit %0d differs", name, dst_beat, flits_checked));
    void'(expected.pop_front());
    void'(sent_cycle.pop_front());
    if (dst_last != (dst_beat == 3))
      tb_error($sformatf("%s m_flit_last %0d on beat %0d", name, dst_last, dst_beat));
    if (dst_beat == 3) begin
      dst_beat = 0;
      flits_checked++;
    end else dst_beat++;
  endfunction

  // Reset of the sending die: a flit it had begun is never sent whole, so it is dropped
  function automatic void src_reset();
    for (int b = 0; b < src_beat && expected.size() > 0; b++) begin
      void'(expected.pop_back());
      void'(sent_cycle.pop_back());
    end
    if (src_beat != 0) flits_dropped++;
    src_beat = 0;
  endfunction

  // Reset of the receiving die: the rest of a flit it was releasing never arrives
  function automatic void dst_reset();
    if (dst_beat != 0) begin
      for (int b = dst_beat; b < 4 && expected.size() > 0; b++) begin
        void'(expected.pop_front());
        void'(sent_cycle.pop_front());
      end
      dst_beat = 0;
      flits_dropped++;
    end
  endfunction

  function automatic bit drained(bit report);
    while (expected.size() > 0 && sent_cycle[0] < forgive_before) begin
      void'(expected.pop_front());
      void'(sent_cycle.pop_front());
    end
    if (expected.size() > 0 && report)
      tb_error($sformatf("%s %0d raw flit beats never delivered", name, expected.size()));
    return expected.size() == 0;
  endfunction

  always @(posedge lclk) begin
    cycle <= cycle + 1;
    if (src_valid === 1'b1 && src_ready === 1'b1) begin
      expected.push_back(src_data);
      sent_cycle.push_back(cycle);
      src_beat = (src_beat + 1) % 4;
    end
    if (dst_valid === 1'b1 && dst_ready === 1'b1) dst_event();
  end

endmodule
