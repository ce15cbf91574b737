// One message class of the testbench link: store and forward with delay. With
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

  typedef struct {
    beat_t  beats[$];
    longint due;
  } msg_t;

  beat_t        rx_beats [$];
  int           rx_slots;
  logic         rx_open;
  logic   [6:0] rx_len;
  msg_t         flight   [$];
  int           tx_index;
  longint       cycle;
  logic         show;

  initial begin
    errors   = 0;
    messages = 0;
  end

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
      rx_beats.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (!link_up) begin
        rx_open <= 1'b0;
        rx_slots = 0;
        rx_beats.delete();
      end else begin
        if (rx_open && !src_valid) begin
          $display("ERROR %s: valid dropped inside a message", NAME);
          errors++;
        end
        if (src_valid && src_ready) begin
          beat_t b;
          if (!rx_open) begin
            rx_len <= src_len;
            if (src_cnt != 3'd1) begin
              $display("ERROR %s: header beat cnt %0d", NAME, src_cnt);
              errors++;
            end
          end else if (src_len != rx_len) begin
            $display("ERROR %s: len changed inside a message", NAME);
            errors++;
          end
          if (src_cnt == 3'd0 || src_cnt > 3'd4) begin
            $display("ERROR %s: bad cnt %0d", NAME, src_cnt);
            errors++;
          end
          b.data = src_data;
          b.cnt  = src_cnt;
          b.last = src_last;
          rx_beats.push_back(b);
          rx_slots += src_cnt;
          rx_open <= ~src_last;
          if (src_last) begin
            msg_t m;
            if (rx_slots != src_len) begin
              $display("ERROR %s: %0d slots against len %0d", NAME, rx_slots, src_len);
              errors++;
            end
            m.beats = rx_beats;
            m.due   = cycle + ((stall_pct == 0) ? 0 : $urandom_range(MAX_DELAY));
            if (flight.size() > 0 && flight[$].due > m.due) begin
              m.due = flight[$].due;
            end
            flight.push_back(m);
            rx_beats.delete();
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
