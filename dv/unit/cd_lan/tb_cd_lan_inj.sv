// Bit errors on the receive lanes of one die: armed flips of chosen lane
// words, and random errors at a bit error rate per lane

module tb_cd_lan_inj #(
    parameter int REQS = 8
) (
    input  logic         lclk,
    input  logic [575:0] in_data,
    input  logic [ 17:0] in_eidle,
    output logic [575:0] out_data
);

  // Word kinds a flip can aim at
  localparam int K_ALIGN = 0;
  localparam int K_MARKER = 1;
  localparam int K_SYNC = 2;
  localparam int K_ZERO = 3;
  localparam int K_LTEST = 4;
  localparam int K_BEAT0 = 5;

  // Armed flips
  bit           req_on     [REQS];
  int           req_lane   [REQS];
  int           req_kind   [REQS];
  int           req_skip   [REQS];
  int           req_count  [REQS];
  logic [ 31:0] req_mask   [REQS];
  logic [127:0] req_pos    [REQS];
  bit           req_header [REQS];
  int           req_at     [REQS];
  longint       req_cycle  [REQS];
  int           req_fired  [REQS];
  int           req_period [REQS];
  int           req_phase  [REQS];

  // Words since the last SYNC on each lane, so that word n carries beat word
  // lR + n mod R
  int           word_index [18];

  // Random errors
  real          rate       [18];
  logic [ 31:0] noise      [18];
  int           noise_bits;
  bit           quiet_at_sync;
  logic [ 63:0] draw;
  longint       cycle;

  function automatic bit kind_match(int kind, logic [31:0] word);
    case (kind)
      K_ALIGN:  return word[31:16] == 16'hA11C;
      K_MARKER: return word[31:16] == 16'hDE5C;
      K_SYNC:   return word == 32'h3C5A_A5C3;
      K_ZERO:   return word == 32'h0;
      default:  return 1'b0;
    endcase
  endfunction

  function automatic bit is_header(logic [31:0] word);
    return word[31:16] == 16'h7E57 && word[15:5] == 11'd0;
  endfunction

  function automatic bit word_match(int r);
    if (req_kind[r] == K_BEAT0) return word_index[req_lane[r]] % req_period[r] == req_phase[r];
    return kind_match(req_kind[r], in_data[32*req_lane[r]+:32]);
  endfunction

  // Whether request r flips the word now on its lane
  function automatic bit req_hit(int r);
    if (!req_on[r]) return 1'b0;
    if (req_kind[r] == K_LTEST) return req_header[r] && req_pos[r][req_at[r]];
    return word_match(r) && req_skip[r] == 0;
  endfunction

  always_comb begin
    out_data = in_data;
    for (int q = 0; q < 18; q++) begin
      if (!in_eidle[q]) out_data[32*q+:32] = out_data[32*q+:32] ^ noise[q];
    end
    for (int r = 0; r < REQS; r++) begin
      if (req_hit(r)) out_data[32*req_lane[r]+:32] = out_data[32*req_lane[r]+:32] ^ req_mask[r];
    end
  end

  always @(posedge lclk) begin
    cycle <= cycle + 1;
    for (int r = 0; r < REQS; r++) begin
      logic [31:0] word;
      if (req_on[r]) begin
        word = in_data[32*req_lane[r]+:32];
        if (req_hit(r)) begin
          req_fired[r]++;
          if (req_fired[r] == 1) req_cycle[r] = cycle;
        end
        if (req_kind[r] == K_LTEST) begin
          if (!req_header[r]) begin
            if (is_header(word)) begin
              req_header[r] = 1'b1;
              req_at[r] = 1;
            end
          end else if (req_at[r] == 127) begin
            req_on[r] = 1'b0;
          end else begin
            req_at[r]++;
          end
        end else if (word_match(r)) begin
          if (req_skip[r] > 0) req_skip[r]--;
          else if (--req_count[r] == 0) req_on[r] = 1'b0;
        end
      end
    end

    for (int q = 0; q < 18; q++) begin
      if (in_data[32*q+:32] == 32'h3C5A_A5C3) word_index[q] <= 0;
      else word_index[q] <= word_index[q] + 1;
    end

    // Bit errors for the next cycle, drawn per bit from a xorshift generator,
    // because Verilator takes a $urandom inside the bit loop only once
    if (draw == '0) draw = {$urandom, $urandom} | 64'h1;
    for (int q = 0; q < 18; q++) begin
      logic [31:0] flips;
      flips = '0;
      if (quiet_at_sync && in_data[32*q+:32] == 32'h3C5A_A5C3) rate[q] = 0.0;
      if (rate[q] > 0.0) begin
        for (int b = 0; b < 32; b++) begin
          draw = draw ^ (draw << 13);
          draw = draw ^ (draw >> 7);
          draw = draw ^ (draw << 17);
          if (real'(draw[63:32]) / 4294967296.0 < rate[q]) flips[b] = 1'b1;
        end
      end
      noise[q] <= flips;
      if (!in_eidle[q]) noise_bits += $countones(noise[q]);
    end
  end

  // A single bit somewhere in the word, or in the lane number of an ALIGN word
  function automatic logic [31:0] one_bit(bit id_only);
    return 32'h1 << (id_only ? $urandom_range(4) : $urandom_range(31));
  endfunction

  // Flip count words of a kind on receive lane q after skip of them have passed
  task automatic arm(int r, int q, int kind, int skip, int count, logic [31:0] mask);
    req_lane[r]   = q;
    req_kind[r]   = kind;
    req_skip[r]   = skip;
    req_count[r]  = count;
    req_mask[r]   = mask;
    req_fired[r]  = 0;
    req_cycle[r]  = -1;
    req_period[r] = 1;
    req_phase[r]  = 0;
    req_header[r] = 1'b0;
    req_on[r]     = 1'b1;
  endtask

  // Flip the words at the given positions of the next lane-test block on lane q
  task automatic arm_block(int r, int q, logic [127:0] positions);
    arm(r, q, K_LTEST, 0, 0, one_bit(1'b0));
    req_pos[r] = positions;
  endtask

  // Flip the word of a given beat phase on lane q, for a width of R words
  // per beat, after skip of them have passed
  task automatic arm_phase(int r, int q, int period, int phase, int skip, logic [31:0] mask);
    arm(r, q, K_BEAT0, skip, 1, mask);
    req_period[r] = period;
    req_phase[r]  = phase;
  endtask

  initial begin
    cycle = 0;
    noise_bits = 0;
    quiet_at_sync = 1'b0;
    draw = '0;
    for (int q = 0; q < 18; q++) begin
      rate[q]  = 0.0;
      noise[q] = '0;
      word_index[q] = 0;
    end
    for (int r = 0; r < REQS; r++) begin
      req_on[r]    = 1'b0;
      req_fired[r] = 0;
      req_pos[r]   = '0;
    end
  end

endmodule
