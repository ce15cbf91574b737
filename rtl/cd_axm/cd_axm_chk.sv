// Assertions for cd_axm, bound into every instance

module cd_axm_chk (
    input logic         lclk,
    input logic         lrst_n,
    input logic         axm_flush,
    input logic         cfg_xmon_en,
    input logic         trn_link_up,
    input logic         trn_link_lost,
    input logic [  7:0] m_axi_awid,
    input logic [ 47:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_awlock,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [511:0] m_axi_wdata,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  7:0] m_axi_arid,
    input logic [ 47:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_arlock,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         m_axi_rlast,
    input logic         axm_pck_rsp_valid,
    input logic [511:0] axm_pck_rsp_data,
    input logic [  2:0] axm_pck_rsp_cnt,
    input logic         axm_pck_rsp_last,
    input logic [  6:0] axm_pck_rsp_len,
    input logic         pck_axm_rsp_ready,
    input logic         axm_pck_rsp_next_valid,
    input logic [  2:0] axm_pck_rsp_next_cnt,
    input logic         axm_pck_rsp_next_last,
    input logic         pck_axm_rsp_next_ready,
    input logic         axm_pck_b_valid,
    input logic [127:0] axm_pck_b_data,
    input logic         pck_axm_b_ready,
    input logic         axm_pwr_idle
);

  logic rsp_in_msg;
  int   rsp_slots;
  int   w_beats;

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rsp_in_msg <= 1'b0;
      rsp_slots  <= 0;
    end else if (axm_flush) begin
      rsp_in_msg <= 1'b0;
      rsp_slots  <= 0;
    end else if (axm_pck_rsp_next_valid && pck_axm_rsp_next_ready) begin
      rsp_in_msg <= ~axm_pck_rsp_next_last;
      rsp_slots  <= axm_pck_rsp_next_last ? 0 : int'(axm_pck_rsp_next_cnt);
    end else if (axm_pck_rsp_valid && pck_axm_rsp_ready) begin
      rsp_in_msg <= ~axm_pck_rsp_last;
      rsp_slots  <= axm_pck_rsp_last ? 0 : rsp_slots + int'(axm_pck_rsp_cnt);
    end
  end

  // AXI request channels hold until taken
  a_ar_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arlock}
  ));
  a_aw_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awlock}
  ));
  a_w_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // The monitor answers exclusives itself, so none reaches the far port
  a_xmon_ar :
  assert property (@(posedge lclk) disable iff (!lrst_n) m_axi_arvalid && cfg_xmon_en && $past(
      cfg_xmon_en, 4
  ) |-> !m_axi_arlock);
  a_xmon_aw :
  assert property (@(posedge lclk) disable iff (!lrst_n) m_axi_awvalid && cfg_xmon_en && $past(
      cfg_xmon_en, 4
  ) |-> !m_axi_awlock);

  // Message sources hold and never stall inside a message
  a_rsp_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n || axm_flush)
      axm_pck_rsp_valid && !pck_axm_rsp_ready |=> axm_flush ||
      (axm_pck_rsp_valid && $stable(
      {axm_pck_rsp_data, axm_pck_rsp_cnt, axm_pck_rsp_last}
  )));
  a_rsp_no_gap :
  assert property (@(posedge lclk) disable iff (!lrst_n || axm_flush) rsp_in_msg |->
      axm_pck_rsp_valid);
  a_rsp_len :
  assert property (@(posedge lclk) disable iff (!lrst_n || axm_flush)
      axm_pck_rsp_valid && axm_pck_rsp_last |-> rsp_slots + int'(axm_pck_rsp_cnt) ==
      int'(axm_pck_rsp_len))
  else
    $error(
        "cd_axm: R message of %0d slots against len %0d",
        rsp_slots + int'(axm_pck_rsp_cnt),
        axm_pck_rsp_len
    );
  a_rsp_beats :
  assert property (@(posedge lclk) disable iff (!lrst_n || axm_flush)
      axm_pck_rsp_valid |-> axm_pck_rsp_len <= 7'd65);
  a_b_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n || axm_flush)
      axm_pck_b_valid && !pck_axm_b_ready |=> axm_flush ||
      (axm_pck_b_valid && $stable(
      axm_pck_b_data
  )));
  a_b_opcode :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      axm_pck_b_valid |-> axm_pck_b_data[7:0] == 8'h05);

  // Nothing is sent while flushing, and flushing starts at link loss
  a_flush_quiet :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      axm_flush |-> !axm_pck_rsp_valid && !axm_pck_b_valid);
  a_flush_entry :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_link_lost |=> axm_flush);

  // Staging and counters stay in range
  a_stage_count :
  assert property (@(posedge lclk) disable iff (!lrst_n) cd_axm.u_rstage.u_seg.stg_count <= 7'd64);
  a_queue_count :
  assert property (@(posedge lclk) disable iff (!lrst_n) cd_axm.u_rstage.q_count <= 4'd8);
  a_msgq_room :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_axm.u_rstage.u_build.q_count + {2'd0, cd_axm.u_rstage.u_build.q_pushes} <= 4'd8);
  a_rd_count :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      !(cd_axm.u_rd.rd_outstanding == 9'd0 && m_axi_rvalid && m_axi_rready && m_axi_rlast));
  a_wr_count :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      !(cd_axm.u_wr.wr_outstanding == 9'd0 && m_axi_bvalid && m_axi_bready));

  // Cases worth seeing
  c_four_segments :
  cover property (@(posedge lclk) cd_axm.u_rstage.bld_start_msg && cd_axm.u_rstage.q_take4);
  c_stage_full :
  cover property (@(posedge lclk) m_axi_rvalid && !m_axi_rready && !axm_flush);
  c_b_packed :
  cover property (@(posedge lclk) axm_pck_b_valid && axm_pck_b_data[9:8] == 2'd3);
  c_xmon_pass :
  cover property (@(posedge lclk) cd_axm.u_wr.wr_aw_push && cd_axm.u_wr.wst_excl);
  c_xmon_fail :
  cover property (@(posedge lclk) cd_axm.u_wr.wr_local_q);
  c_zero_fill :
  cover property (@(posedge lclk) cd_axm.u_wr.wr_fill);
  c_idle :
  cover property (@(posedge lclk) axm_pwr_idle && trn_link_up);

endmodule

bind cd_axm cd_axm_chk u_chk (.*);
