// Assertions for cd_stm, bound into every instance

module cd_stm_chk (
    input logic         lclk,
    input logic         lrst_n,
    input logic         stm_flush,
    input logic         trn_link_lost,
    input logic         pwr_port_block,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [511:0] m_axis_tdata,
    input logic [ 63:0] m_axis_tkeep,
    input logic         m_axis_tlast,
    input logic [  7:0] m_axis_tid,
    input logic [  7:0] m_axis_tdest,
    input logic [  7:0] m_axis_tuser,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic         s_flit_valid,
    input logic         s_flit_ready,
    input logic [511:0] m_flit_data,
    input logic         m_flit_last,
    input logic         m_flit_valid,
    input logic         m_flit_ready,
    input logic         stm_pck_st_valid,
    input logic [511:0] stm_pck_st_data,
    input logic [  2:0] stm_pck_st_cnt,
    input logic         stm_pck_st_last,
    input logic [  6:0] stm_pck_st_len,
    input logic         pck_stm_st_ready,
    input logic         stm_pck_st_next_valid,
    input logic [  2:0] stm_pck_st_next_cnt,
    input logic         stm_pck_st_next_last,
    input logic         pck_stm_st_next_ready,
    input logic         stm_pck_raw_valid,
    input logic [511:0] stm_pck_raw_data,
    input logic [  2:0] stm_pck_raw_cnt,
    input logic         stm_pck_raw_last,
    input logic [  6:0] stm_pck_raw_len,
    input logic         pck_stm_raw_ready,
    input logic         stm_pck_raw_next_valid,
    input logic [  2:0] stm_pck_raw_next_cnt,
    input logic         stm_pck_raw_next_last,
    input logic         pck_stm_raw_next_ready,
    input logic         stm_pck_raw_busy,
    input logic         upk_stm_raw_valid,
    input logic [  2:0] upk_stm_raw_cnt,
    input logic         upk_stm_raw_first,
    input logic         upk_stm_raw_last,
    input logic         stm_pwr_idle,
    input logic         stm_reg_cut
);

  logic st_in_msg;
  logic raw_in_msg;
  int   st_slots;
  int   raw_slots;

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      st_in_msg  <= 1'b0;
      raw_in_msg <= 1'b0;
      st_slots   <= 0;
      raw_slots  <= 0;
    end else if (stm_flush) begin
      st_in_msg  <= 1'b0;
      raw_in_msg <= 1'b0;
      st_slots   <= 0;
      raw_slots  <= 0;
    end else begin
      if (stm_pck_st_next_valid && pck_stm_st_next_ready) begin
        st_in_msg <= ~stm_pck_st_next_last;
        st_slots  <= stm_pck_st_next_last ? 0 : int'(stm_pck_st_next_cnt);
      end else if (stm_pck_st_valid && pck_stm_st_ready) begin
        st_in_msg <= ~stm_pck_st_last;
        st_slots  <= stm_pck_st_last ? 0 : st_slots + int'(stm_pck_st_cnt);
      end
      if (stm_pck_raw_next_valid && pck_stm_raw_next_ready) begin
        raw_in_msg <= ~stm_pck_raw_next_last;
        raw_slots  <= stm_pck_raw_next_last ? 0 : int'(stm_pck_raw_next_cnt);
      end else if (stm_pck_raw_valid && pck_stm_raw_ready) begin
        raw_in_msg <= ~stm_pck_raw_last;
        raw_slots  <= stm_pck_raw_last ? 0 : raw_slots + int'(stm_pck_raw_cnt);
      end
    end
  end

  // Output ports hold until taken
  a_m_axis_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n) m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tid, m_axis_tdest, m_axis_tuser}
  ));
  a_m_flit_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n) m_flit_valid && !m_flit_ready |=>
      m_flit_valid && $stable(
      {m_flit_data, m_flit_last}
  ));

  // Inputs are closed while blocked, apart from the tail of a cut packet or flit
  a_block_axis :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      pwr_port_block && !cd_stm.u_tx.tx_port_drop |-> !s_axis_tready);
  a_block_flit :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      pwr_port_block && !cd_stm.u_raw.rtx_drop |-> !s_flit_ready);
  a_down_axis :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      stm_flush && !cd_stm.u_tx.tx_port_drop |-> !s_axis_tready);

  // Message sources hold and never stall inside a message
  a_st_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n || stm_flush)
      stm_pck_st_valid && !pck_stm_st_ready |=> stm_flush ||
      (stm_pck_st_valid && $stable(
      {stm_pck_st_data, stm_pck_st_cnt, stm_pck_st_last}
  )));
  a_st_no_gap :
  assert property (@(posedge lclk) disable iff (!lrst_n || stm_flush) st_in_msg |->
      stm_pck_st_valid);
  a_st_len :
  assert property (@(posedge lclk) disable iff (!lrst_n || stm_flush)
      stm_pck_st_valid && stm_pck_st_last |-> st_slots + int'(stm_pck_st_cnt) ==
      int'(stm_pck_st_len));
  a_raw_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n || stm_flush)
      stm_pck_raw_valid && !pck_stm_raw_ready |=> stm_flush ||
      (stm_pck_raw_valid && $stable(
      {stm_pck_raw_data, stm_pck_raw_cnt, stm_pck_raw_last}
  )));
  a_raw_no_gap :
  assert property (@(posedge lclk) disable iff (!lrst_n || stm_flush) raw_in_msg |->
      stm_pck_raw_valid);
  a_raw_len :
  assert property (@(posedge lclk) disable iff (!lrst_n || stm_flush)
      stm_pck_raw_valid && stm_pck_raw_last |-> raw_slots + int'(stm_pck_raw_cnt) ==
      int'(stm_pck_raw_len) && stm_pck_raw_len == 7'd17);
  a_raw_next_beside_last :
  assert property (@(posedge lclk) disable iff (!lrst_n || stm_flush)
      stm_pck_raw_next_valid |-> stm_pck_raw_valid && stm_pck_raw_last);
  a_raw_busy :
  assert property (@(posedge lclk) disable iff (!lrst_n || stm_flush)
      stm_pck_raw_valid || raw_in_msg |-> stm_pck_raw_busy);

  // A closing beat carries no data and only follows a link loss
  a_cut_beat :
  assert property (@(posedge lclk) disable iff (!lrst_n) stm_reg_cut |-> stm_flush);
  a_flush_entry :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_link_lost |=> stm_flush);

  // Internal queues never overflow
  a_msgq_room :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_stm.u_tx.u_build.q_count + {2'd0, cd_stm.u_tx.u_build.q_pushes} <= 4'd8);
  a_stage_count :
  assert property (@(posedge lclk) disable iff (!lrst_n) cd_stm.u_tx.u_seg.stg_count <= 7'd64);
  a_tx_room :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_stm.u_raw.rtx_claim |-> cd_stm.u_raw.rtx_held < 3'd4);
  a_tx_held :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_stm.u_raw.rtx_flits <= cd_stm.u_raw.rtx_held && cd_stm.u_raw.rtx_held <= 3'd4);
  a_rx_fifo :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_stm.u_raw.rrx_push |-> cd_stm.u_raw.rrx_fifo_ready);
  a_rx_rawq_range :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_stm.u_raw.u_rx_fifo.rawq_stored + cd_stm.u_raw.u_rx_fifo.rawq_head <= 16);

  // A waiting head is read again, so its word is never written meanwhile
  a_rx_rawq_head_kept :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_stm.u_raw.u_rx_fifo.rawq_hold && cd_stm.u_raw.u_rx_fifo.rawq_push |->
      cd_stm.u_raw.u_rx_fifo.rawq_wr_ptr != cd_stm.u_raw.u_rx_fifo.rawq_head_ptr);
  // Every raw beat from cd_upk is four data slots, framed on the beat count
  a_rx_raw_four :
  assert property (@(posedge lclk) disable iff (!lrst_n || stm_flush)
      upk_stm_raw_valid |-> upk_stm_raw_cnt == 3'd4);
  a_rx_raw_first :
  assert property (@(posedge lclk) disable iff (!lrst_n || stm_flush)
      upk_stm_raw_valid |-> upk_stm_raw_first == (cd_stm.u_raw.rrx_in_beat == 2'd0));
  a_rx_raw_last :
  assert property (@(posedge lclk) disable iff (!lrst_n || stm_flush)
      upk_stm_raw_valid |-> upk_stm_raw_last == (cd_stm.u_raw.rrx_in_beat == 2'd3));
  a_raw_flit_whole :
  assert property (@(posedge lclk) disable iff (!lrst_n) m_flit_valid |-> cd_stm.u_raw.rrx_fifo_valid);

  // The closing beat goes to a TID that is still open
  a_cut_open :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_stm.u_rx.cut_state == 2'd3 |-> cd_stm.u_rx.rx_open[cd_stm.u_rx.cut_tid]);

  // Cases worth seeing
  c_side :
  cover property (@(posedge lclk) cd_stm.u_tx.bld_start_msg && cd_stm.u_tx.dsc_side);
  c_timeout :
  cover property (@(posedge lclk) cd_stm.u_tx.u_seg.seg_timeout);
  c_key_change :
  cover property (@(posedge lclk) cd_stm.u_tx.tx_push && cd_stm.u_tx.u_seg.seg_change);
  c_discard :
  cover property (@(posedge lclk) s_axis_tvalid && cd_stm.u_tx.tx_port_drop);
  c_cut :
  cover property (@(posedge lclk) stm_reg_cut);
  c_raw_next :
  cover property (@(posedge lclk) stm_pck_raw_next_valid && pck_stm_raw_next_ready);
  c_raw_pad :
  cover property (@(posedge lclk) cd_stm.u_raw.rrx_pad);
  c_idle :
  cover property (@(posedge lclk) stm_pwr_idle && !trn_link_lost);

endmodule

bind cd_stm cd_stm_chk u_chk (.*);
