// Formal harness for cd_rtx_tx

`include "cd_fv_defs.svh"

module cd_rtx_tx_fv (
    input logic        lclk,
    input logic        lrst_n,
    input logic        pck_offer,
    input logic [ 7:0] pck_byte,
    input logic        pck_rtx_wlm,
    input logic [39:0] crd_rtx_credits,
    input logic [ 4:0] crd_rtx_starved,
    input logic        crd_rtx_reclaim,
    input logic        crd_rtx_owed,
    input logic        lan_rtx_ready,
    input logic        trn_link_up,
    input logic        trn_link_init,
    input logic        pwr_rtx_tx_on,
    input logic [ 1:0] trn_rtx_width,
    input logic [ 7:0] cfg_replay_timeout_in,
    input logic [ 7:0] cfg_ack_coalesce_in,
    input logic [ 7:0] cfg_retrain_thresh_in,
    input logic [ 7:0] rx_cum_ack,
    input logic        rx_hdr_valid,
    input logic [ 7:0] rx_hdr_ack,
    input logic        rx_hdr_nak,
    input logic        rx_dup,
    input logic        rx_nak_req,
    input logic        rx_burst_end,
    input logic        rx_flit_start,
    input logic        pick
);

  `include "cd_flit_defs.vh"

  localparam logic [7:0] WINDOW = 8'(CD_REPLAY_FLITS);

  // Configuration, loaded in reset and held
  logic [15:0] cfg_replay_timeout;
  logic [ 7:0] cfg_ack_coalesce;
  logic [ 7:0] cfg_retrain_thresh;

  always_ff @(posedge lclk) begin
    if (!lrst_n) begin
      cfg_replay_timeout <= {8'd0, cfg_replay_timeout_in};
      cfg_ack_coalesce   <= cfg_ack_coalesce_in;
      cfg_retrain_thresh <= cfg_retrain_thresh_in;
    end
  end

  // cd_pck: beats 0 to 3 in order, each held until taken, no pause inside a
  // payload, and a fresh start at beat 0 after link initialisation
  logic         pck_rtx_valid;
  logic [  1:0] pck_rtx_beat;
  logic [  7:0] pck_rtx_byte;
  logic [511:0] pck_rtx_data;
  logic         rtx_pck_ready;
  logic         pck_take;

  assign pck_take     = pck_rtx_valid && rtx_pck_ready;
  assign pck_rtx_data = {504'd0, pck_rtx_byte};

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      pck_rtx_valid <= 1'b0;
      pck_rtx_beat  <= 2'd0;
      pck_rtx_byte  <= 8'd0;
    end else if (trn_link_init) begin
      pck_rtx_valid <= 1'b0;
      pck_rtx_beat  <= 2'd0;
    end else if (!pck_rtx_valid || pck_take) begin
      pck_rtx_valid <= (pck_take && pck_rtx_beat != 2'd3) || pck_offer;
      pck_rtx_byte  <= pck_byte;
      if (pck_take) pck_rtx_beat <= pck_rtx_beat + 2'd1;
    end
  end

  // Unit under proof
  logic         rtx_crd_hdr_sent;
  logic         rtx_lan_valid;
  logic [511:0] rtx_lan_data;
  logic [  1:0] rtx_lan_width;
  logic         tx_busy;
  logic         tx_idle;
  logic         tx_retrain;
  logic         tx_evt_sent;
  logic         tx_evt_nak_sent;
  logic         tx_evt_replay;
  logic         tx_evt_timeout;
  logic         tx_wlm_done;

  cd_rtx_tx u_dut (
      .lclk              (lclk),
      .lrst_n            (lrst_n),
      .pck_rtx_valid     (pck_rtx_valid),
      .pck_rtx_data      (pck_rtx_data),
      .pck_rtx_beat      (pck_rtx_beat),
      .pck_rtx_wlm       (pck_rtx_wlm),
      .pck_rtx_pending   (pck_offer),
      .rtx_pck_ready     (rtx_pck_ready),
      .crd_rtx_credits   (crd_rtx_credits),
      .crd_rtx_starved   (crd_rtx_starved),
      .crd_rtx_reclaim   (crd_rtx_reclaim),
      .crd_rtx_owed      (crd_rtx_owed),
      .rtx_crd_hdr_sent  (rtx_crd_hdr_sent),
      .rtx_lan_valid     (rtx_lan_valid),
      .rtx_lan_data      (rtx_lan_data),
      .rtx_lan_width     (rtx_lan_width),
      .lan_rtx_ready     (lan_rtx_ready),
      .trn_fec_on        (1'b0),
      .rtx_fec_sof       (),
      .tx_evt_lm_replay  (),
      .trn_link_up       (trn_link_up),
      .trn_link_init     (trn_link_init),
      .pwr_rtx_tx_on     (pwr_rtx_tx_on),
      .trn_rtx_width     (trn_rtx_width),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_ack_coalesce  (cfg_ack_coalesce),
      .cfg_retrain_thresh(cfg_retrain_thresh),
      .rx_cum_ack        (rx_cum_ack),
      .rx_hdr_valid      (rx_hdr_valid),
      .rx_hdr_ack        (rx_hdr_ack),
      .rx_hdr_nak        (rx_hdr_nak),
      .rx_hdr_starved    (crd_rtx_starved),
      .rx_dup            (rx_dup),
      .rx_nak_req        (rx_nak_req),
      .rx_burst_end      (rx_burst_end),
      .rx_flit_start     (rx_flit_start),
      .tx_busy           (tx_busy),
      .tx_idle           (tx_idle),
      .tx_retrain        (tx_retrain),
      .tx_evt_sent       (tx_evt_sent),
      .tx_evt_nak_sent   (tx_evt_nak_sent),
      .tx_evt_replay     (tx_evt_replay),
      .tx_evt_timeout    (tx_evt_timeout),
      .tx_wlm_done       (tx_wlm_done)
  );

  // Reference window: every payload started by cd_pck takes the next
  // sequence number, and an ACK inside the open window closes flits up to it
  logic [7:0] ref_next;
  logic [7:0] ref_acked;
  logic [7:0] ref_open;
  logic [7:0] ref_gain;
  logic       ref_ack_move;

  assign ref_open     = ref_next - ref_acked - 8'd1;
  assign ref_gain     = rx_hdr_ack - ref_acked;
  assign ref_ack_move = rx_hdr_valid && ref_gain != 8'd0 && ref_gain <= ref_open;

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      ref_next  <= CD_SEQ_INIT;
      ref_acked <= CD_ACK_INIT;
    end else if (trn_link_init) begin
      ref_next  <= CD_SEQ_INIT;
      ref_acked <= CD_ACK_INIT;
    end else begin
      if (pck_take && pck_rtx_beat == 2'd0) ref_next <= ref_next + 8'd1;
      if (ref_ack_move) ref_acked <= rx_hdr_ack;
    end
  end

  // Tracked payload beat
  logic       tracked;
  logic       tracked_live;
  logic [7:0] tracked_seq;
  logic [1:0] tracked_beat;
  logic [7:0] tracked_byte;
  logic       tracked_open;

  // Once acknowledged the tracked flit is retired for good, because its
  // sequence number comes back 256 flits later
  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      tracked      <= 1'b0;
      tracked_live <= 1'b0;
      tracked_seq  <= 8'd0;
      tracked_beat <= 2'd0;
      tracked_byte <= 8'd0;
    end else if (trn_link_init) begin
      tracked      <= 1'b0;
      tracked_live <= 1'b0;
    end else if (pck_take && pick && !tracked) begin
      tracked      <= 1'b1;
      tracked_live <= 1'b1;
      tracked_seq  <= (pck_rtx_beat == 2'd0) ? ref_next : ref_next - 8'd1;
      tracked_beat <= pck_rtx_beat;
      tracked_byte <= pck_rtx_byte;
    end else if (!tracked_open) begin
      tracked_live <= 1'b0;
    end
  end

  assign tracked_open = tracked_live && (8'(tracked_seq - ref_acked - 8'd1) < ref_open);

  // Wire beats: a slot is a cycle in which cd_lan takes a beat, and an empty
  // slot ends any flit
  logic [1:0] wire_beat;
  logic [1:0] wire_kind;
  logic [7:0] wire_seq;
  logic [1:0] wire_kind_now;
  logic [7:0] wire_seq_now;
  logic [7:0] wire_byte;
  logic       wire_data;
  logic [7:0] acked_slot1;
  logic [7:0] acked_slot2;
  logic [7:0] acked_slot3;

  assign wire_kind_now = (wire_beat == 2'd0) ? rtx_lan_data[1:0] : wire_kind;
  assign wire_seq_now  = (wire_beat == 2'd0) ? rtx_lan_data[15:8] : wire_seq;
  assign wire_byte     = (wire_beat[1] == 1'b0) ? rtx_lan_data[71:64] : rtx_lan_data[103:96];
  assign wire_data     = lan_rtx_ready && rtx_lan_valid && wire_kind_now == CD_KIND_DATA;

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wire_beat   <= 2'd0;
      wire_kind   <= 2'd0;
      wire_seq    <= 8'd0;
      acked_slot1 <= CD_ACK_INIT;
      acked_slot2 <= CD_ACK_INIT;
      acked_slot3 <= CD_ACK_INIT;
    end else if (lan_rtx_ready) begin
      wire_beat   <= rtx_lan_valid ? wire_beat + 2'd1 : 2'd0;
      wire_kind   <= wire_kind_now;
      wire_seq    <= wire_seq_now;
      acked_slot1 <= ref_acked;
      acked_slot2 <= acked_slot1;
      acked_slot3 <= acked_slot2;
    end
  end

  // Property terms
  logic tracked_on_wire;
  logic replay_mismatch;
  logic seq_not_open;

  assign tracked_on_wire = wire_data && tracked_open && wire_seq_now == tracked_seq &&
      wire_beat == tracked_beat;
  assign replay_mismatch = tracked_on_wire && wire_byte != tracked_byte;
  assign seq_not_open = wire_data && wire_beat == 2'd0 &&
      8'(wire_seq_now - acked_slot3 - 8'd1) >= 8'(ref_next - acked_slot3 - 8'd1);

`ifdef FORMAL
  // Start in reset
  logic fv_started = 1'b0;
  always_ff @(posedge lclk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!lrst_n);

`ifdef CD_FV_X16
  // cd_lan takes a beat in every cycle while the link is up
  always_comb if (lrst_n && trn_link_up && !trn_link_init) assume (lan_rtx_ready);
`endif

  // Induction helpers on internal state
  logic [7:0] ram_byte;
  logic       new_in_flit;
  logic       new_in_step;
  logic       tracked_untaken;

  assign ram_byte = u_dut.u_replay_ram.g_flops.ram_mem[{tracked_seq[4:0], tracked_beat}][7:0];
  assign new_in_flit = u_dut.tx_in_flit && u_dut.tx_src == 2'd0;
  assign new_in_step = u_dut.tx_seq == ref_next - 8'd1 && u_dut.tx_beat == pck_rtx_beat &&
      pck_rtx_valid;
  assign tracked_untaken = tracked_live && tracked_seq == ref_next - 8'd1 &&
      pck_rtx_beat != 2'd0 && tracked_beat >= pck_rtx_beat;

  `CD_FV_ASSERT(h_next, lclk, lrst_n, u_dut.tx_next_seq == ref_next)
  `CD_FV_ASSERT(h_acked, lclk, lrst_n, u_dut.tx_acked == ref_acked)
  `CD_FV_ASSERT(h_ram, lclk, lrst_n, !tracked_open || ram_byte == tracked_byte)
  `CD_FV_ASSERT(h_new_flit, lclk, lrst_n, !new_in_flit || new_in_step)
  `CD_FV_ASSERT(h_tracked_taken, lclk, lrst_n, !tracked_untaken)
  `CD_FV_ASSERT(h_in_flit, lclk, lrst_n, !u_dut.tx_in_flit || u_dut.tx_beat != 2'd0)
  `CD_FV_ASSERT(h_pck_idle, lclk, lrst_n, new_in_flit || pck_rtx_beat == 2'd0)
`endif

  // The window never exceeds 32 flits
  `CD_FV_ASSERT(a_window, lclk, lrst_n, ref_open <= WINDOW)

  // An open flit goes out again with the payload it was taken with, so its
  // replay entry has not been reused
  `CD_FV_ASSERT(a_replay_payload, lclk, lrst_n, !replay_mismatch)

  // Every data flit sent carries a sequence number that was open when the
  // flit entered the pipeline three slots earlier
  `CD_FV_ASSERT(a_seq_open, lclk, lrst_n, !seq_not_open)

  // Reachability
  `CD_FV_COVER(c_tracked_sent, lclk, lrst_n, tracked_on_wire)

endmodule
