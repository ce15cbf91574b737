// Shared testbench types, error reporting and AXI address arithmetic

package tb_pkg;

  import "DPI-C" function int unsigned tb_crc32(
    input bit [2047:0] flit,
    input int offset,
    input int length,
    input int unsigned start
  );

  int unsigned error_count = 0;
  longint unsigned lclk_cycle = 0;

  function automatic void tb_error(string text);
    error_count++;
    $display("ERROR @%0d %s", lclk_cycle, text);
  endfunction

  function automatic void tb_note(string text);
    $display("NOTE  @%0d %s", lclk_cycle, text);
  endfunction

  // AXI burst types and responses
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_EXOKAY = 2'd1;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  typedef struct packed {
    logic [7:0]  id;
    logic [47:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    logic [3:0]  cache;
    logic [2:0]  prot;
    logic [3:0]  qos;
    logic [3:0]  region;
    logic [7:0]  user;
  } axi_req_t;

  typedef struct packed {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
    logic [7:0]   user;
  } axi_w_t;

  typedef struct packed {
    logic [7:0]   id;
    logic [511:0] data;
    logic [1:0]   resp;
    logic         last;
    logic [7:0]   user;
  } axi_r_t;

  typedef struct packed {
    logic [511:0] data;
    logic [63:0]  keep;
    logic         last;
    logic [7:0]   id;
    logic [7:0]   dest;
    logic [7:0]   user;
  } axis_beat_t;

  // Address of beat n of a burst (AXI4 rules)
  function automatic logic [47:0] beat_addr(axi_req_t req, int n);
    longint unsigned bytes = 64'd1 << req.size;
    longint unsigned start = req.addr;
    longint unsigned aligned = (start / bytes) * bytes;
    longint unsigned total = bytes * (req.len + 1);
    longint unsigned low;
    if (req.burst == BURST_FIXED) return req.addr;
    if (n == 0) return req.addr;
    if (req.burst == BURST_WRAP) begin
      low = (start / total) * total;
      return 48'(low + ((aligned + n * bytes - low) % total));
    end
    return 48'(aligned + n * bytes);
  endfunction

  // Byte lanes a beat may use
  function automatic logic [63:0] beat_lanes(axi_req_t req, int n);
    logic [47:0] address = beat_addr(req, n);
    int bytes = 1 << req.size;
    int first = address % 64;
    int aligned_first = (first / bytes) * bytes;
    logic [63:0] mask = '0;
    for (int k = 0; k < 64; k++) begin
      if (k >= first && k < aligned_first + bytes) mask[k] = 1'b1;
    end
    return mask;
  endfunction

  // Power-on memory contents, so reads of unwritten bytes still check something
  // (the pattern of tb_axi_mem with no address aliasing)
  function automatic logic [7:0] mem_init_byte(logic [47:0] address);
    logic [31:0] word = 32'(address[37:6] * 32'h9E37_79B9) ^ 32'(address[5:2] * 32'h0101_0101);
    return word[8*address[1:0]+:8];
  endfunction

  function automatic logic [511:0] random_beat();
    logic [511:0] value;
    for (int k = 0; k < 16; k++) value[32*k+:32] = $urandom;
    return value;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Lane scrambler, one 32-bit word
  function automatic logic [31:0] scramble_word(input logic [31:0] word, inout logic [22:0] state);
    logic [31:0] result;
    logic key;
    for (int i = 0; i < 32; i++) begin
      key = state[22] ^ state[17];
      result[i] = word[i] ^ key;
      state = {state[21:0], key};
    end
    return result;
  endfunction

endpackage
