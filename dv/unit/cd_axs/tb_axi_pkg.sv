// Field encodings and AXI address arithmetic shared by the testbench models

package tb_axi_pkg;

  localparam int LINES = 2048;
  localparam int PAGES = 32;

  // Side fields are functions of ID and address, so the far port can check them
  function automatic logic [7:0] ax_user(logic [7:0] id, logic [47:0] addr);
    return id ^ addr[13:6] ^ addr[47:40];
  endfunction

  function automatic logic [3:0] ax_qos(logic [7:0] id);
    return id[3:0] ^ id[7:4];
  endfunction

  function automatic logic [3:0] ax_region(logic [47:0] addr);
    return addr[15:12] ^ addr[35:32];
  endfunction

  function automatic logic [3:0] ax_cache(logic [47:0] addr);
    return addr[9:6] ^ addr[27:24];
  endfunction

  function automatic logic [2:0] ax_prot(logic [47:0] addr);
    return addr[8:6] ^ addr[22:20];
  endfunction

  // WUSER changes every five beats for odd IDs, which cuts write segments
  // short; even IDs keep one WUSER and fill 16-beat segments
  function automatic logic [7:0] w_user(logic [7:0] id, int beat);
    return id ^ (id[0] ? 8'(beat / 5) : 8'd0);
  endfunction

  // RUSER changes every six beats for IDs with bit 1 set
  function automatic logic [7:0] r_user(logic [7:0] id, int beat);
    return (id + 8'h33) ^ (id[1] ? 8'(beat / 6) : 8'd0);
  endfunction

  function automatic logic [7:0] b_user(logic [7:0] id);
    return id ^ 8'hA5;
  endfunction

  function automatic int line_of(logic [47:0] addr);
    return int'(addr[16:6]);
  endfunction

  function automatic logic [511:0] init_line(int index);
    logic [511:0] v;
    for (int w = 0; w < 16; w++) v[32*w+:32] = 32'(index * 32'h9E37_79B9) ^ 32'(w * 32'h0101_0101);
    return v;
  endfunction

  // Beat address of an AXI4 burst (AMBA AXI4 specification, burst addressing)
  function automatic logic [47:0] beat_addr(logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                                            logic [1:0] burst, int beat);
    longint bytes;
    longint total;
    longint aligned;
    longint lower;
    longint a;
    bytes   = longint'(1) << size;
    total   = bytes * (longint'(len) + 1);
    aligned = (longint'(addr) / bytes) * bytes;
    if (burst == 2'b00) return addr;
    if (beat == 0) return addr;
    a = aligned + bytes * beat;
    if (burst == 2'b10) begin
      lower = (longint'(addr) / total) * total;
      while (a >= lower + total) a -= total;
    end
    return 48'(a);
  endfunction

endpackage
