// APB4 master

module tb_apb (
    input  logic        aclk,
    input  logic        arst_n,
    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  import tb_pkg::*;

  string name = "apb";
  bit busy = 0;
  localparam int READY_LIMIT = 2000;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Bus values for the next falling edge
  logic [11:0] next_paddr = '0;
  logic next_psel = 1'b0;
  logic next_penable = 1'b0;
  logic next_pwrite = 1'b0;
  logic [31:0] next_pwdata = '0;
  logic [3:0] next_pstrb = '0;

  // The tasks are inlined at every call, where each nonblocking assignment to the bus
  // would get a flag of its own that is tested at every evaluation. The tasks set
  // the copies above with blocking assignments instead, and this process puts them on
  // the bus half a cycle later, still ahead of the rising edge that samples them.
  always @(negedge aclk) begin
    paddr <= next_paddr;
    psel <= next_psel;
    penable <= next_penable;
    pwrite <= next_pwrite;
    pwdata <= next_pwdata;
    pstrb <= next_pstrb;
  end

  task automatic transfer(input logic [11:0] address, input bit write, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] read_data,
                          output bit error);
    int waited = 0;
    while (busy) @(posedge aclk);
    busy = 1;
    @(posedge aclk);
    next_paddr = address;
    next_pwrite = write;
    next_pwdata = write ? data : 32'h0;
    next_pstrb = write ? strobe : 4'h0;
    next_psel = 1'b1;
    next_penable = 1'b0;
    @(posedge aclk);
    next_penable = 1'b1;
    @(posedge aclk);
    while (pready !== 1'b1 && waited < READY_LIMIT) begin
      waited++;
      @(posedge aclk);
    end
    if (waited >= READY_LIMIT) tb_error($sformatf("%s no PREADY at 0x%03h", name, address));
    read_data = prdata;
    error = pslverr === 1'b1;
    next_psel = 1'b0;
    next_penable = 1'b0;
    busy = 0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    transfer(address, 1'b1, data, 4'hF, unused, error);
    if (error) tb_error($sformatf("%s PSLVERR on write of 0x%03h", name, address));
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    transfer(address, 1'b0, 32'h0, 4'h0, data, error);
    if (error) tb_error($sformatf("%s PSLVERR on read of 0x%03h", name, address));
  endtask

  // Plain access that reports PSLVERR to the caller instead
  task automatic apb_access(input logic [11:0] address, input bit write, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output bit error);
    transfer(address, write, data, strobe, read_data, error);
  endtask

  // Poll until every bit of mask is set; max_cycles counts lclk cycles
  task automatic apb_poll(input logic [11:0] address, input logic [31:0] mask, input int max_cycles,
                          output bit ok);
    longint unsigned start = lclk_cycle;
    logic [31:0] value;
    logic [31:0] previous = 32'hFFFF_FFFF;
    bit trace = $test$plusargs("POLL_TRACE");
    ok = 0;
    forever begin
      apb_read(address, value);
      if (trace && value != previous)
        tb_note($sformatf("%s 0x%03h reads %h", name, address, value));
      previous = value;
      if ((value & mask) == mask) begin
        ok = 1;
        break;
      end
      if (lclk_cycle - start > longint'(max_cycles)) begin
        tb_error($sformatf(
                 "%s poll of 0x%03h for 0x%08h timed out after %0d cycles, last 0x%08h",
                 name,
                 address,
                 mask,
                 max_cycles,
                 value
                 ));
        break;
      end
    end
  endtask

endmodule
