// Formal harnesses in random simulation

`timescale 1ns / 1ps

module cd_fv_tb;

  localparam int CYCLES_DEFAULT = 200000;

  int                  cycles;
  int unsigned         seed;

  logic                clk;
  logic                rst_n;
  logic                wclk;
  logic                rclk;
  logic                wrst_n;
  logic                rrst_n;

  // cd_fifo harness inputs, one set shared by three depths
  logic                fifo_in_valid;
  logic        [  3:0] fifo_in_data;
  logic                fifo_out_ready;
  logic                fifo_out_ready_probe;
  logic                fifo_probe;
  logic                fifo_pick_first;
  logic                fifo_pick_second;

  // cd_async_fifo harness inputs
  logic                afifo_in_valid;
  logic        [  1:0] afifo_in_data;
  logic                afifo_out_ready;
  logic                afifo_pick;

  // cd_crd harness inputs
  logic                crd_init;
  logic        [ 39:0] crd_alloc;
  logic        [  7:0] crd_cap;
  logic        [ 15:0] crd_poll;
  logic                crd_use_valid;
  logic        [  2:0] crd_use_class;
  logic        [  6:0] crd_use_slots;
  logic        [  4:0] crd_pck_starved;
  logic                crd_lm_ready;
  logic                crd_hdr_valid;
  logic        [ 39:0] crd_hdr_credits;
  logic        [  4:0] crd_hdr_starved;
  logic                crd_hdr_reclaim;
  logic                crd_hdr_sent;
  logic        [  4:0] crd_arrive;
  logic        [  4:0] crd_row_free;
  logic                crd_upk_lm_valid;
  logic        [127:0] crd_upk_lm_data;

  // cd_rtx_tx harness inputs
  logic                rtx_offer;
  logic        [  7:0] rtx_byte;
  logic                rtx_wlm;
  logic        [ 39:0] rtx_credits;
  logic        [  4:0] rtx_starved;
  logic                rtx_reclaim;
  logic                rtx_owed;
  logic                rtx_ready;
  logic                rtx_link_up;
  logic                rtx_link_init;
  logic                rtx_tx_on;
  logic        [  1:0] rtx_width;
  logic        [  7:0] rtx_cum_ack;
  logic                rtx_hdr_valid;
  logic        [  7:0] rtx_hdr_ack;
  logic                rtx_hdr_nak;
  logic                rtx_dup;
  logic                rtx_nak_req;
  logic                rtx_burst_end;
  logic                rtx_flit_start;
  logic                rtx_pick;
  logic        [  1:0] rtx_rhythm;

  cd_fifo_fv #(
      .WIDTH(4),
      .DEPTH(1)
  ) u_fifo_d1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (fifo_in_valid),
      .in_data        (fifo_in_data),
      .out_ready      (fifo_out_ready),
      .out_ready_probe(fifo_out_ready_probe),
      .probe          (fifo_probe),
      .pick_first     (fifo_pick_first),
      .pick_second    (fifo_pick_second)
  );

  cd_fifo_fv #(
      .WIDTH(4),
      .DEPTH(3)
  ) u_fifo_d3 (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (fifo_in_valid),
      .in_data        (fifo_in_data),
      .out_ready      (fifo_out_ready),
      .out_ready_probe(fifo_out_ready_probe),
      .probe          (fifo_probe),
      .pick_first     (fifo_pick_first),
      .pick_second    (fifo_pick_second)
  );

  cd_fifo_fv #(
      .WIDTH(4),
      .DEPTH(4)
  ) u_fifo_d4 (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (fifo_in_valid),
      .in_data        (fifo_in_data),
      .out_ready      (fifo_out_ready),
      .out_ready_probe(fifo_out_ready_probe),
      .probe          (fifo_probe),
      .pick_first     (fifo_pick_first),
      .pick_second    (fifo_pick_second)
  );

  cd_async_fifo_fv #(
      .WIDTH (2),
      .ADDR_W(1)
  ) u_afifo_a1 (
      .wclk     (wclk),
      .wrst_n   (wrst_n),
      .in_valid (afifo_in_valid),
      .in_data  (afifo_in_data),
      .rclk     (rclk),
      .rrst_n   (rrst_n),
      .out_ready(afifo_out_ready),
      .pick     (afifo_pick)
  );

  cd_async_fifo_fv #(
      .WIDTH (2),
      .ADDR_W(2)
  ) u_afifo_a2 (
      .wclk     (wclk),
      .wrst_n   (wrst_n),
      .in_valid (afifo_in_valid),
      .in_data  (afifo_in_data),
      .rclk     (rclk),
      .rrst_n   (rrst_n),
      .out_ready(afifo_out_ready),
      .pick     (afifo_pick)
  );

  cd_crd_fv u_crd (
      .lclk            (clk),
      .lrst_n          (rst_n),
      .trn_link_init   (crd_init),
      .cfg_crd_alloc_in(crd_alloc),
      .cfg_pool_cap_in (crd_cap),
      .cfg_crd_poll_in (crd_poll),
      .use_valid_in    (crd_use_valid),
      .use_class       (crd_use_class),
      .use_slots       (crd_use_slots),
      .pck_crd_starved (crd_pck_starved),
      .pck_crd_lm_ready(crd_lm_ready),
      .hdr_valid_in    (crd_hdr_valid),
      .hdr_credits     (crd_hdr_credits),
      .hdr_starved     (crd_hdr_starved),
      .hdr_reclaim     (crd_hdr_reclaim),
      .rtx_crd_hdr_sent(crd_hdr_sent),
      .arrive_in       (crd_arrive),
      .row_free_in     (crd_row_free),
      .upk_lm_valid_in (crd_upk_lm_valid),
      .upk_lm_data     (crd_upk_lm_data)
  );

  cd_rtx_tx_fv u_rtx (
      .lclk                 (clk),
      .lrst_n               (rst_n),
      .pck_offer            (rtx_offer),
      .pck_byte             (rtx_byte),
      .pck_rtx_wlm          (rtx_wlm),
      .crd_rtx_credits      (rtx_credits),
      .crd_rtx_starved      (rtx_starved),
      .crd_rtx_reclaim      (rtx_reclaim),
      .crd_rtx_owed         (rtx_owed),
      .lan_rtx_ready        (rtx_ready),
      .trn_link_up          (rtx_link_up),
      .trn_link_init        (rtx_link_init),
      .pwr_rtx_tx_on        (rtx_tx_on),
      .trn_rtx_width        (rtx_width),
      .cfg_replay_timeout_in(8'd200),
      .cfg_ack_coalesce_in  (8'd4),
      .cfg_retrain_thresh_in(8'd8),
      .rx_cum_ack           (rtx_cum_ack),
      .rx_hdr_valid         (rtx_hdr_valid),
      .rx_hdr_ack           (rtx_hdr_ack),
      .rx_hdr_nak           (rtx_hdr_nak),
      .rx_dup               (rtx_dup),
      .rx_nak_req           (rtx_nak_req),
      .rx_burst_end         (rtx_burst_end),
      .rx_flit_start        (rtx_flit_start),
      .pick                 (rtx_pick)
  );

  // Events seen, so that a run that never reaches them can be told apart
  int fifo_tracked_out;
  int afifo_tracked_out;
  int crd_releases;
  int crd_rows_max;
  int rtx_tracked_sent;
  int rtx_window_max;

  always @(posedge clk) begin
    if (u_fifo_d3.second_out) fifo_tracked_out++;
    if (u_crd.lm_new) crd_releases++;
    if (rst_n && int'(u_crd.rx_sum) > crd_rows_max) crd_rows_max = int'(u_crd.rx_sum);
    if (u_rtx.wire_data && u_rtx.tracked_open && u_rtx.wire_seq_now == u_rtx.tracked_seq &&
        u_rtx.wire_beat == u_rtx.tracked_beat) begin
      rtx_tracked_sent++;
    end
    if (rst_n && int'(u_rtx.ref_open) > rtx_window_max) rtx_window_max = int'(u_rtx.ref_open);
  end

  always @(posedge rclk) if (u_afifo_a2.tracked_out) afifo_tracked_out++;

  // Clocks
  initial begin
    clk  = 1'b0;
    wclk = 1'b0;
    rclk = 1'b0;
  end

  always #5 clk = ~clk;
  always #6 wclk = ~wclk;
  always #4.5 rclk = ~rclk;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Link-domain stimulus
  always @(negedge clk) begin
    fifo_in_valid        <= chance(60);
    fifo_in_data         <= 4'($urandom);
    fifo_out_ready       <= chance(50);
    fifo_out_ready_probe <= chance(50);
    fifo_probe           <= chance(1);
    fifo_pick_first      <= chance(10);
    fifo_pick_second     <= chance(10);

    crd_init             <= rst_n && chance(1) && chance(5);
    crd_use_valid        <= chance(40);
    crd_use_class        <= 3'($urandom_range(5));
    crd_use_slots        <= 7'($urandom_range(1, 73));
    crd_pck_starved      <= chance(10) ? 5'($urandom) : 5'd0;
    crd_lm_ready         <= chance(50);
    crd_hdr_valid        <= chance(30);
    for (int c = 0; c < 5; c++) begin
      crd_hdr_credits[c*8+:8] <= u_crd.sent_grant[c*8+:8] + 8'($urandom_range(0, 6));
      crd_upk_lm_data[16+c*8+:8] <= 8'($urandom_range(0, 3));
    end
    crd_hdr_starved         <= chance(20) ? 5'($urandom) : 5'd0;
    crd_hdr_reclaim         <= chance(10);
    crd_hdr_sent            <= chance(20);
    crd_arrive              <= 5'($urandom);
    crd_row_free            <= 5'($urandom);
    crd_upk_lm_valid        <= chance(5);
    crd_upk_lm_data[15:0]   <= chance(80) ? 16'h0108 : 16'($urandom);
    crd_upk_lm_data[127:56] <= '0;

    rtx_offer               <= chance(70);
    rtx_byte                <= 8'($urandom);
    rtx_wlm                 <= chance(2);
    rtx_credits             <= {$urandom, 8'($urandom)};
    rtx_starved             <= 5'($urandom);
    rtx_reclaim             <= chance(5);
    rtx_owed                <= chance(5);
    rtx_rhythm              <= rtx_rhythm + 2'd1;
    rtx_link_up             <= rtx_link_up ? !(chance(1) && chance(10)) : chance(5);
    rtx_link_init           <= rst_n && chance(1) && chance(3);
    rtx_tx_on               <= !chance(2);
    rtx_width               <= 2'($urandom_range(2));
    rtx_cum_ack             <= 8'($urandom);
    rtx_hdr_valid           <= chance(rtx_ack_percent);
    rtx_hdr_ack             <= u_rtx.ref_acked + 8'($urandom_range(0, 34));
    rtx_hdr_nak             <= chance(3);
    rtx_dup                 <= chance(2);
    rtx_nak_req             <= chance(2);
    rtx_burst_end           <= chance(3);
    rtx_flit_start          <= chance(10);
    rtx_pick                <= chance(5);
  end

  // cd_lan takes beats at the x16, x8 or x4 rhythm, and the partner's ACKs
  // come often or seldom, both switched now and then
  logic [1:0] rtx_mode;
  int unsigned rtx_ack_percent;

  always @(negedge clk) begin
    if (chance(1)) rtx_mode <= 2'($urandom_range(2));
    if (chance(1)) rtx_ack_percent <= chance(50) ? 1 : 25;
    case (rtx_mode)
      2'd0: rtx_ready <= 1'b1;
      2'd1: rtx_ready <= rtx_rhythm[0];
      default: rtx_ready <= rtx_rhythm == 2'd0;
    endcase
  end

  // Write and read side stimulus of the dual-clock FIFO
  always @(negedge wclk) begin
    afifo_in_valid <= chance(60);
    afifo_in_data  <= 2'($urandom);
    afifo_pick     <= chance(10);
  end

  always @(negedge rclk) afifo_out_ready <= chance(50);

  initial begin
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = CYCLES_DEFAULT;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    rst_n           = 1'b0;
    wrst_n          = 1'b0;
    rrst_n          = 1'b0;
    rtx_link_up     = 1'b0;
    rtx_mode        = 2'd0;
    rtx_rhythm      = 2'd0;
    rtx_ack_percent = 25;
    crd_alloc       = {8'd5, 8'd19, 8'd17, 8'd19, 8'd1};
    crd_cap         = 8'd96;
    crd_poll        = 16'd512;
    repeat (4) @(posedge clk);
    rst_n  = 1'b1;
    wrst_n = 1'b1;
    rrst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);

      // A reset of the link domain or of one side of the dual-clock FIFO
      // now and then, which also restarts the tracked transactions
      if (chance(1) && chance(5)) begin
        rst_n = 1'b0;
        repeat (2) @(posedge clk);
        rst_n = 1'b1;
      end
      if (chance(1) && chance(2)) begin
        if (chance(50)) wrst_n = 1'b0;
        else rrst_n = 1'b0;
        repeat (3) @(posedge clk);
        wrst_n = 1'b1;
        rrst_n = 1'b1;
      end
    end

    $display("cd_fv_tb: %0d cycles, tracked FIFO entries out %0d and %0d", cycles,
             fifo_tracked_out, afifo_tracked_out);
    $display("cd_fv_tb: credit releases %0d, most rows granted %0d", crd_releases, crd_rows_max);
    $display("cd_fv_tb: tracked replay beats sent %0d, widest window %0d", rtx_tracked_sent,
             rtx_window_max);
    if (fifo_tracked_out == 0 || afifo_tracked_out == 0 || crd_releases == 0 ||
        rtx_tracked_sent == 0 || rtx_window_max < 32) begin
      $display("ERROR: an event the properties depend on never happened");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
