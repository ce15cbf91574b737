// Stream reference model for one direction: beats once, in order per TID, unchanged

module tb_axis_ref (
    input logic               lclk,
    input tb_pkg::axis_beat_t src,
    input logic               src_valid,
    input logic               src_ready,
    input tb_pkg::axis_beat_t dst,
    input logic               dst_valid,
    input logic               dst_ready
);

  import tb_pkg::*;

  string name = "stream";
  bit allow_loss = 0;

  // Beats accepted before this cycle and never delivered were lost with the link
  longint unsigned forgive_before = 0;
  int unsigned beats_lost = 0;

  int unsigned beats_checked = 0;
  int unsigned packets_cut = 0;
  longint unsigned latency_first = 0;

  axis_beat_t expected[256][$];
  bit dst_open[256];
  logic [7:0] dst_dest[256];
  longint unsigned sent_cycle[256][$];
  longint unsigned cycle = 0;
  longint unsigned last_latency = 0;
  longint unsigned latency_log[$];

  function automatic string describe(axis_beat_t b);
    return $sformatf("tid %0d tdest %0d tuser %h last %0d keep %h", b.id, b.dest, b.user, b.last,
                     b.keep);
  endfunction

  function automatic void dst_event();
    axis_beat_t want;
    if (allow_loss && dst.keep == '0 && dst.last) begin
      // Packet closed by link loss: the rest of it up to TLAST is not delivered
      packets_cut++;
      if (!dst_open[dst.id])
        tb_error($sformatf("%s closing beat for tid %0d with no packet open", name, dst.id));
      else if (dst.dest != dst_dest[dst.id] || dst.data != '0 || dst.user != '0)
        tb_error($sformatf(
                 "%s closing beat %s: expected tdest %0d with TDATA and TUSER zero",
                 name,
                 describe(
                     dst
                 ),
                 dst_dest[dst.id]
                 ));
      dst_open[dst.id] = 0;
      while (expected[dst.id].size() > 0) begin
        want = expected[dst.id].pop_front();
        void'(sent_cycle[dst.id].pop_front());
        if (want.last) break;
      end
      return;
    end
    // Whole packets may be lost with the link, so resynchronise on packet starts
    if (allow_loss || forgive_before > 0) begin
      while (expected[dst.id].size() > 0 && expected[dst.id][0] != dst &&
             sent_cycle[dst.id][0] < forgive_before) begin
        do begin
          want = expected[dst.id].pop_front();
          void'(sent_cycle[dst.id].pop_front());
          beats_lost++;
        end while (!want.last && expected[dst.id].size() > 0);
      end
    end
    if (expected[dst.id].size() == 0) begin
      tb_error($sformatf("%s unexpected beat %s", name, describe(dst)));
      return;
    end
    want = expected[dst.id].pop_front();
    last_latency = cycle - sent_cycle[dst.id].pop_front();
    latency_log.push_back(last_latency);
    if (want != dst) begin
      tb_error($sformatf(
               "%s beat differs: seen %s%s, expected %s",
               name,
               describe(
                   dst
               ),
               want.data != dst.data ? " (data differs)" : "",
               describe(
                   want
               )
               ));
    end
    beats_checked++;
    dst_open[dst.id] = !dst.last;
    dst_dest[dst.id] = dst.dest;
  endfunction

  // Reset of the receiving die abandons its open packets without a closing beat
  function automatic void dst_reset();
    for (int id = 0; id < 256; id++) dst_open[id] = 0;
  endfunction

  function automatic bit drained(bit report);
    bit ok = 1;
    for (int id = 0; id < 256; id++) begin
      while (expected[id].size() > 0 && sent_cycle[id][0] < forgive_before) begin
        void'(expected[id].pop_front());
        void'(sent_cycle[id].pop_front());
        beats_lost++;
      end
      if (expected[id].size() > 0) begin
        ok = 0;
        if (report)
          tb_error($sformatf(
                   "%s tid %0d has %0d beats never delivered", name, id, expected[id].size()));
      end
    end
    return ok;
  endfunction

  initial for (int id = 0; id < 256; id++) dst_open[id] = 0;

  always @(posedge lclk) begin
    cycle <= cycle + 1;
    if (src_valid === 1'b1 && src_ready === 1'b1) begin
      expected[src.id].push_back(src);
      sent_cycle[src.id].push_back(cycle);
    end
    if (dst_valid === 1'b1 && dst_ready === 1'b1) dst_event();
  end

endmodule
