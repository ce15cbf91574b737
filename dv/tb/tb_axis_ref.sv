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

  // One accepted beat. A packet ends at TLAST, or at its last accepted beat when a
  // reset of the sending die cut it, and packet_sent is the cycle of its first beat.
  typedef struct {
    axis_beat_t beat;
    longint unsigned sent;
    longint unsigned packet_sent;
    bit first;
    bit finish;
  } entry_t;

  string name = "stream";
  bit allow_loss = 0;

  // Packets begun before this cycle and never delivered were lost with the link
  longint unsigned forgive_before = 0;
  int unsigned beats_lost = 0;

  int unsigned beats_checked = 0;
  int unsigned packets_cut = 0;
  longint unsigned latency_first = 0;

  entry_t expected[256][$];
  bit src_open[256];
  bit src_discard[256];
  longint unsigned src_packet_sent[256];
  bit dst_open[256];
  int dst_beat[256];
  logic [7:0] dst_dest[256];
  longint unsigned cycle = 0;
  longint unsigned last_latency = 0;
  longint unsigned latency_log[$];

  function automatic string describe(axis_beat_t b);
    return $sformatf("tid %0d tdest %0d tuser %h last %0d keep %h", b.id, b.dest, b.user, b.last,
                     b.keep);
  endfunction

  // Drop the rest of the packet at the head of a TID, through its end. Beats of it
  // that the source has yet to offer are discarded as they are accepted.
  function automatic void drop_packet_rest(int id);
    entry_t want;
    while (expected[id].size() > 0) begin
      want = expected[id].pop_front();
      beats_lost++;
      if (want.finish) return;
    end
    if (src_open[id]) begin
      src_open[id] = 0;
      src_discard[id] = 1;
    end
  endfunction

  function automatic void src_event();
    entry_t entry;
    if (src_discard[src.id]) begin
      beats_lost++;
      if (src.last) src_discard[src.id] = 0;
      return;
    end
    if (!src_open[src.id]) src_packet_sent[src.id] = cycle;
    entry.beat = src;
    entry.sent = cycle;
    entry.packet_sent = src_packet_sent[src.id];
    entry.first = !src_open[src.id];
    entry.finish = src.last;
    expected[src.id].push_back(entry);
    src_open[src.id] = !src.last;
  endfunction

  function automatic void dst_event();
    entry_t want;
    if (allow_loss && dst.keep == '0 && dst.last) begin
      // Packet closed by link loss: the rest of it up to its end is not delivered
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
      if (dst_open[dst.id] && (expected[dst.id].size() == 0 || !expected[dst.id][0].first))
        drop_packet_rest(dst.id);
      dst_open[dst.id] = 0;
      return;
    end

    // Whole packets may be lost with the link, so resynchronise on packet starts
    while (expected[dst.id].size() > 0 && expected[dst.id][0].beat != dst &&
           expected[dst.id][0].first &&
           (allow_loss || expected[dst.id][0].packet_sent < forgive_before))
      drop_packet_rest(dst.id);

    if (expected[dst.id].size() == 0) begin
      tb_error($sformatf("%s unexpected beat %s", name, describe(dst)));
      return;
    end
    want = expected[dst.id].pop_front();
    last_latency = cycle - want.sent;
    latency_log.push_back(last_latency);
    if (want.first && dst_open[dst.id])
      tb_error($sformatf(
               "%s tid %0d: a new packet starts while the previous one is open at m_axis",
               name,
               dst.id
               ));
    if (want.first) dst_beat[dst.id] = 0;
    if (want.beat != dst) begin
      tb_error($sformatf(
               "%s beat differs: seen %s%s, expected %s",
               name,
               describe(
                   dst
               ),
               want.beat.data != dst.data ? " (data differs)" : "",
               describe(
                   want.beat
               )
               ));
      // Where in the packet, and the first 16 bytes that differ
      for (int q = 0; q < 4; q++)
        if (want.beat.data[128*q+:128] != dst.data[128*q+:128]) begin
          tb_error($sformatf("%s tid %0d beat %0d of its packet, bytes %0d-%0d: seen %h, expected %h",
                             name, dst.id, dst_beat[dst.id], 16 * q, 16 * q + 15,
                             dst.data[128*q+:128], want.beat.data[128*q+:128]));
          break;
        end
    end
    dst_beat[dst.id]++;
    beats_checked++;
    dst_open[dst.id] = !want.finish;
    dst_dest[dst.id] = dst.dest;
  endfunction

  // Reset of the sending die: packets it had begun end at their last accepted beat
  function automatic void src_reset();
    for (int id = 0; id < 256; id++) begin
      if (src_open[id] && expected[id].size() > 0) expected[id][$].finish = 1;
      src_open[id] = 0;
      src_discard[id] = 0;
    end
  endfunction

  // Reset of the receiving die abandons its open packets without a closing beat. The
  // sender discards their remaining beats, including those it has yet to accept.
  function automatic void dst_reset();
    for (int id = 0; id < 256; id++) begin
      if (!dst_open[id]) continue;
      dst_open[id] = 0;
      if (expected[id].size() == 0 || !expected[id][0].first) drop_packet_rest(id);
    end
  endfunction

  function automatic bit drained(bit report);
    bit ok = 1;
    for (int id = 0; id < 256; id++) begin
      while (expected[id].size() > 0 && expected[id][0].packet_sent < forgive_before) begin
        void'(expected[id].pop_front());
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

  initial
    for (int id = 0; id < 256; id++) begin
      src_open[id] = 0;
      src_discard[id] = 0;
      dst_open[id] = 0;
    end

  always @(posedge lclk) begin
    cycle <= cycle + 1;
    if (src_valid === 1'b1 && src_ready === 1'b1) src_event();
    if (dst_valid === 1'b1 && dst_ready === 1'b1) dst_event();
  end

endmodule
