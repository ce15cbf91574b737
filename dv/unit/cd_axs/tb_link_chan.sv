// One message class of the testbench link: store and forward with delay. The
// source packs a message densely; the consumer gets the header beat alone,
// then side slots and data in beats of four, as cd_upk delivers them. With
// HDR_BESIDE the header beat goes out on dst_hdr beside the first data beat.

module tb_link_chan #(
    parameter string NAME = "chan",
    parameter int MAX_DELAY = 40,
    parameter bit HDR_BESIDE = 1'b0
) (
    input  int           stall_pct,
    input  int           gap_pct,
    input  logic         clk,
    input  logic         rst_n,
    input  logic         link_up,
    input  logic         src_valid,
    input  logic [511:0] src_data,
    input  logic [  2:0] src_cnt,
    input  logic         src_last,
    input  logic [  6:0] src_len,
    output logic         src_ready,
    output logic         dst_valid,
    output logic [511:0] dst_data,
    output logic [  2:0] dst_cnt,
    output logic         dst_first,
    output logic [127:0] dst_hdr,
    output logic         dst_last,
    input  logic         dst_ready,
    output int           errors,
    output int           messages
);

  typedef struct {
    logic [511:0] data;
    logic [2:0]   cnt;
    logic         last;
  } beat_t;

  typedef beat_t beats_t[$];

  typedef struct {
    beat_t  beats[$];
    longint due;
  } msg_t;

  logic   [127:0] rx_slots_q[$];
  int             rx_slots;
  logic           rx_open;
  logic   [  6:0] rx_len;
  msg_t           flight    [$];
  int             tx_index;
  longint         cycle;
  logic           show;

  initial begin
    errors   = 0;
    messages = 0;
  end

  // Side slots of a write or stream header
  function automatic int side_slots(input logic [127:0] hdr);
    int beats;
    bit side;
    case (hdr[7:0])
      8'h02: begin
        beats = int'(hdr[104:101]) + 1;
        side  = hdr[105];
      end
      8'h03: begin
        beats = int'(hdr[11:8]) + 1;
        side  = hdr[12];
      end
      8'h06: begin
        beats = int'(hdr[35:32]) + 1;
        side  = hdr[36];
      end
      default: begin
        beats = 0;
        side  = 1'b0;
      end
    endcase
    return side ? (beats + 1) / 2 : 0;
  endfunction

  // Header alone, then side slots, then data, in beats of up to four
  function automatic beats_t consumer_beats(input logic [127:0] slots[$]);
    beats_t out;
    beat_t  b;
    int pos, side_end, chunk;
    b.data = '0;
    b.data[127:0] = slots[0];
    b.cnt = 3'd1;
    b.last = (slots.size() == 1);
    out.push_back(b);
    side_end = 1 + side_slots(slots[0]);
    pos = 1;
    while (pos < slots.size()) begin
      chunk = ((pos < side_end) ? side_end : slots.size()) - pos;
      if (chunk > 4) chunk = 4;
      b.data = '0;
      for (int i = 0; i < chunk; i++) b.data[i*128+:128] = slots[pos+i];
      b.cnt = 3'(chunk);
      pos += chunk;
      b.last = (pos == slots.size());
      out.push_back(b);
    end
    return out;
  endfunction

  // Source side: random stalls, and the source must hold valid inside a message.
  // Ready goes high only while valid is offered, as cd_pck grants only a class
  // with a message waiting, so a source cannot lean on idle ready cycles to
  // empty its queues (on a flush it must drop them itself).
  logic ready_roll;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_roll <= 1'b0;
    end else begin
      ready_roll <= ($urandom_range(99) >= stall_pct);
    end
  end

  assign src_ready = ready_roll & src_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_open <= 1'b0;
      rx_slots = 0;
      rx_slots_q.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (!link_up) begin
        rx_open <= 1'b0;
        rx_slots = 0;
        rx_slots_q.delete();
      end else begin
        if (rx_open && !src_valid) begin
          $display("ERROR %s: valid dropped inside a message", NAME);
          errors++;
        end
        if (src_valid && src_ready) begin
          beat_t b;
          if (!rx_open) begin
            rx_len <= src_len;
          end else if (src_len != rx_len) begin
            $display("ERROR %s: len changed inside a message", NAME);
            errors++;
          end
          if (src_cnt == 3'd0 || src_cnt > 3'd4) begin
            $display("ERROR %s: bad cnt %0d", NAME, src_cnt);
            errors++;
          end
          if (!src_last && src_cnt != 3'd4) begin
            $display("ERROR %s: beat of %0d slots inside a message", NAME, src_cnt);
            errors++;
          end
          for (int i = 0; i < int'(src_cnt); i++) rx_slots_q.push_back(src_data[i*128+:128]);
          rx_slots += src_cnt;
          rx_open <= ~src_last;
          if (src_last) begin
            msg_t m;
            if (rx_slots != src_len) begin
              $display("ERROR %s: %0d slots against len %0d", NAME, rx_slots, src_len);
              errors++;
            end
            m.beats = consumer_beats(rx_slots_q);
            rx_slots_q.delete();
            m.due = cycle + ((stall_pct == 0) ? 0 : $urandom_range(MAX_DELAY));
            if (flight.size() > 0 && flight[$].due > m.due) begin
              m.due = flight[$].due;
            end
            flight.push_back(m);
            rx_slots = 0;
            messages++;
          end
        end
      end
    end
  end

  // Consumer side: whole messages, gaps between beats allowed
  localparam int FIRST_BEAT = HDR_BESIDE ? 1 : 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight.delete();
      tx_index <= FIRST_BEAT;
      show     <= 1'b0;
    end else if (!link_up) begin
      flight.delete();
      tx_index <= FIRST_BEAT;
      show     <= 1'b0;
    end else begin
      if (dst_valid && dst_ready) begin
        if (tx_index + 1 == flight[0].beats.size()) begin
          void'(flight.pop_front());
          tx_index <= FIRST_BEAT;
        end else begin
          tx_index <= tx_index + 1;
        end
      end
      if (dst_valid && !dst_ready) begin
        show <= 1'b1;
      end else begin
        show <= ($urandom_range(99) >= gap_pct);
      end
    end
  end

  always_comb begin
    dst_valid = 1'b0;
    dst_data  = '0;
    dst_cnt   = '0;
    dst_first = 1'b0;
    dst_hdr   = '0;
    dst_last  = 1'b0;
    if (link_up && show && flight.size() > 0 && flight[0].due <= cycle) begin
      dst_valid = 1'b1;
      dst_data  = flight[0].beats[tx_index].data;
      dst_cnt   = flight[0].beats[tx_index].cnt;
      dst_last  = flight[0].beats[tx_index].last;
      dst_first = (tx_index == FIRST_BEAT);
      if (HDR_BESIDE && dst_first) dst_hdr = flight[0].beats[0].data[127:0];
    end
  end

endmodule
