// NAK count of cd_rtx_rx over directed beat sequences; idle unless +TEST=rx_nak_once

module tb_cd_rtx_nak;

  import "DPI-C" function int unsigned cd_zlib_crc32(
    input bit [2047:0] data,
    input int unsigned len,
    input int unsigned start
  );

  localparam int KIND_DATA = 1;
  localparam int KIND_CTRL = 2;

  typedef bit [2047:0] flit_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic lan_valid = 1'b0;
  logic [511:0] lan_data = '0;
  logic link_init = 1'b0;
  wire nak_req;

  string test_name;
  bit active;
  int naks;
  int errors;

  always #1 clk = ~clk;

  cd_rtx_rx dut (
      .lclk              (clk),
      .lrst_n            (rst_n),
      .lan_rtx_valid     (lan_valid),
      .lan_rtx_data      (lan_data),
      .lan_rtx_data_mode (1'b1),
      .trn_fec_on        (1'b0),
      .fec_rtx_valid     (1'b0),
      .fec_rtx_data      ('0),
      .fec_rtx_flit      (1'b0),
      .fec_rtx_beat      (2'd0),
      .fec_rtx_end       (1'b0),
      .fec_rtx_drop      (1'b0),
      .fec_rtx_uncorr    (1'b0),
      .fec_rtx_corrected (4'd0),
      .trn_link_up       (1'b1),
      .trn_link_init     (link_init),
      .cfg_retrain_thresh(8'd8),
      .rtx_upk_valid     (),
      .rtx_upk_data      (),
      .rtx_upk_beat      (),
      .rtx_crd_hdr_valid (),
      .rtx_crd_credits   (),
      .rtx_crd_starved   (),
      .rtx_crd_reclaim   (),
      .rx_cum_ack        (),
      .rx_hdr_valid      (),
      .rx_hdr_ack        (),
      .rx_hdr_nak        (),
      .rx_dup            (),
      .rx_nak_req        (nak_req),
      .rx_burst_end      (),
      .rx_flit_start     (),
      .rx_retrain        (),
      .rx_evt_accept     (),
      .rx_evt_crc_err    (),
      .rx_evt_fec_end    (),
      .rx_evt_fec_uncorr (),
      .rx_evt_fec_corrected()
  );

  always @(posedge clk) if (active && rst_n && nak_req) naks++;

  // Flit with both CRC fields. A sparse data flit has zero slots, so beats 1
  // to 3 begin with a zero byte like idle beats; a dense one has none of those.
  function automatic flit_t make_flit(int kind, int seq, bit sparse);
    flit_t f;
    bit [2047:0] half;
    bit [31:0] crc1;
    f = '0;
    if (kind == KIND_DATA && !sparse) begin
      for (int i = 0; i < 64; i++) f[32*i+:32] = $urandom;
      f[8*64+:8]  = 8'hA5;
      f[8*128+:8] = 8'hA5;
      f[8*192+:8] = 8'hA5;
    end
    f[63:0]  = '0;
    f[7:0]   = 8'(kind);
    f[15:8]  = (kind == KIND_DATA) ? 8'(seq) : 8'd0;
    f[23:16] = 8'hFF;
    half = '0;
    half[991:0] = f[991:0];
    crc1 = cd_zlib_crc32(half, 124, 0);
    f[8*124+:32] = crc1;
    half[991:0] = f[8*128+:992];
    f[8*252+:32] = cd_zlib_crc32(half, 124, crc1);
    return f;
  endfunction

  task automatic beat(bit [511:0] data);
    lan_valid <= 1'b1;
    lan_data  <= data;
    @(posedge clk);
  endtask

  task automatic idle(int beats);
    repeat (beats) beat('0);
  endtask

  task automatic flit(flit_t f);
    for (int b = 0; b < 4; b++) beat(f[512*b+:512]);
  endtask

  task automatic data(int seq, bit sparse);
    flit(make_flit(KIND_DATA, seq, sparse));
  endtask

  task automatic ctrl();
    flit(make_flit(KIND_CTRL, 0, 1'b1));
  endtask

  task automatic bad_data(int seq, bit sparse);
    flit_t f;
    f = make_flit(KIND_DATA, seq, sparse);
    f[8*100] = ~f[8*100];
    flit(f);
  endtask

  // Fresh link state, flit 0 accepted, then an idle run
  task automatic start_case();
    link_init <= 1'b1;
    idle(1);
    link_init <= 1'b0;
    idle(8);
    naks = 0;
    data(0, 1'b0);
    idle(6);
  endtask

  task automatic end_case(string name, int expected);
    idle(12);
    $display("INFO %s: %0d NAK, %0d expected", name, naks, expected);
    if (naks != expected) begin
      $display("ERROR %s: %0d NAK, %0d expected", name, naks, expected);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    active = (test_name == "rx_nak_once");
    if (active) begin
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      idle(4);

      // A CRC error rearms only after four idle beats that follow the flit
      start_case();
      bad_data(1, 1'b1);
      idle(2);
      data(2, 1'b0);
      end_case("sparse CRC error, two idle beats, gap", 1);

      start_case();
      data(2, 1'b0);
      idle(1);
      data(3, 1'b0);
      end_case("gap, one idle beat, gap", 1);

      start_case();
      data(2, 1'b1);
      idle(4);
      data(3, 1'b0);
      end_case("sparse gap, four idle beats, gap", 2);

      // The trailing beats of a good flit are not idle beats either
      start_case();
      data(2, 1'b1);
      idle(1);
      data(3, 1'b0);
      end_case("sparse gap, one idle beat, gap", 1);

      start_case();
      data(2, 1'b0);
      ctrl();
      idle(1);
      data(3, 1'b0);
      end_case("gap, control flit, one idle beat, gap", 1);

      start_case();
      bad_data(1, 1'b0);
      ctrl();
      idle(1);
      data(2, 1'b0);
      end_case("CRC error, shadow control flit, one idle beat, gap", 1);

      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  end

endmodule
