// Assertions for cd_axs, bound into every instance

module cd_axs_chk (
    input logic         lclk,
    input logic         lrst_n,
    input logic         axs_err_mode,
    input logic         pwr_port_block,
    input logic         trn_link_up,
    input logic         trn_link_lost,
    input logic         s_axi_arvalid,
    input logic         s_axi_arready,
    input logic         s_axi_awvalid,
    input logic         s_axi_awready,
    input logic         s_axi_wvalid,
    input logic         s_axi_wready,
    input logic         s_axi_wlast,
    input logic [  7:0] s_axi_rid,
    input logic [511:0] s_axi_rdata,
    input logic [  1:0] s_axi_rresp,
    input logic         s_axi_rlast,
    input logic [  7:0] s_axi_ruser,
    input logic         s_axi_rvalid,
    input logic         s_axi_rready,
    input logic [  7:0] s_axi_bid,
    input logic [  1:0] s_axi_bresp,
    input logic [  7:0] s_axi_buser,
    input logic         s_axi_bvalid,
    input logic         s_axi_bready,
    input logic         axs_pck_rd_valid,
    input logic [511:0] axs_pck_rd_data,
    input logic         pck_axs_rd_ready,
    input logic         axs_pck_wr_valid,
    input logic [511:0] axs_pck_wr_data,
    input logic [  2:0] axs_pck_wr_cnt,
    input logic         axs_pck_wr_last,
    input logic [  6:0] axs_pck_wr_len,
    input logic         pck_axs_wr_ready,
    input logic         axs_pck_wr_next_valid,
    input logic [  2:0] axs_pck_wr_next_cnt,
    input logic         axs_pck_wr_next_last,
    input logic         pck_axs_wr_next_ready,
    input logic         upk_axs_rsp_valid,
    input logic         upk_axs_rsp_first,
    input logic         axs_upk_rsp_ready,
    input logic         axs_pwr_idle,
    input logic         axs_reg_slverr
);

  logic wr_in_msg;
  int   wr_slots;
  int   rd_outstanding;
  int   wr_outstanding;

  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      wr_in_msg <= 1'b0;
      wr_slots  <= 0;
    end else if (axs_err_mode) begin
      wr_in_msg <= 1'b0;
      wr_slots  <= 0;
    end else if (axs_pck_wr_next_valid && pck_axs_wr_next_ready) begin
      wr_in_msg <= ~axs_pck_wr_next_last;
      wr_slots  <= axs_pck_wr_next_last ? 0 : int'(axs_pck_wr_next_cnt);
    end else if (axs_pck_wr_valid && pck_axs_wr_ready) begin
      wr_in_msg <= ~axs_pck_wr_last;
      wr_slots  <= axs_pck_wr_last ? 0 : wr_slots + int'(axs_pck_wr_cnt);
    end
  end

  // Transactions open at the port, counted from the address handshake to RLAST or B
  always_ff @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rd_outstanding <= 0;
      wr_outstanding <= 0;
    end else begin
      rd_outstanding <= rd_outstanding + int'(s_axi_arvalid && s_axi_arready) -
          int'(s_axi_rvalid && s_axi_rready && s_axi_rlast);
      wr_outstanding <= wr_outstanding + int'(s_axi_awvalid && s_axi_awready) -
          int'(s_axi_bvalid && s_axi_bready);
    end
  end

  a_rd_limit :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      rd_outstanding >= 0 && rd_outstanding <= 128);
  a_wr_limit :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      wr_outstanding >= 0 && wr_outstanding <= 64);
  a_rd_limit_ready :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      rd_outstanding == 128 |-> !s_axi_arready);
  a_wr_limit_ready :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      wr_outstanding == 64 |-> !s_axi_awready);

  // Error mode ends only once every transaction open at the loss has had its
  // last response taken, so the full limits are back
  a_err_end_clean :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      $fell(axs_err_mode) |-> rd_outstanding == 0 && wr_outstanding == 0);

  // Ports are closed in reset and while blocked
  always @(posedge lclk) begin
    if (!lrst_n) begin
      assert (!s_axi_arready && !s_axi_awready && !s_axi_wready)
      else $error("cd_axs: a request port is ready in reset");
    end
  end

  a_block_ar :
  assert property (@(posedge lclk) disable iff (!lrst_n) pwr_port_block |-> !s_axi_arready);
  a_block_aw :
  assert property (@(posedge lclk) disable iff (!lrst_n) pwr_port_block |-> !s_axi_awready);

  // AXI response channels hold until taken
  a_r_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n) s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_ruser}
  ));
  a_b_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n) s_axi_bvalid && !s_axi_bready |=>
      s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp, s_axi_buser}
  ));

  // Message sources hold their beat and never stall inside a message,
  // except that a link loss abandons the message
  a_rd_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n || axs_err_mode)
      axs_pck_rd_valid && !pck_axs_rd_ready |=> axs_err_mode ||
      (axs_pck_rd_valid && $stable(
      axs_pck_rd_data
  )));
  a_wr_hold :
  assert property (@(posedge lclk) disable iff (!lrst_n || axs_err_mode)
      axs_pck_wr_valid && !pck_axs_wr_ready |=> axs_err_mode ||
      (axs_pck_wr_valid && $stable(
      {axs_pck_wr_data, axs_pck_wr_cnt, axs_pck_wr_last}
  )));
  a_wr_no_gap :
  assert property (@(posedge lclk) disable iff (!lrst_n || axs_err_mode)
      wr_in_msg |-> axs_pck_wr_valid);
  a_wr_len :
  assert property (@(posedge lclk) disable iff (!lrst_n || axs_err_mode)
      axs_pck_wr_valid && axs_pck_wr_last |-> wr_slots + int'(axs_pck_wr_cnt) ==
      int'(axs_pck_wr_len));
  a_wr_dense :
  assert property (@(posedge lclk) disable iff (!lrst_n || axs_err_mode)
      axs_pck_wr_valid && !axs_pck_wr_last |-> axs_pck_wr_cnt == 3'd4);

  // An accepted AR is offered as a message in the next cycle
  a_ar_latency :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      s_axi_arvalid && s_axi_arready && !axs_err_mode && trn_link_up |=>
      axs_pck_rd_valid || axs_err_mode);

  // Nothing goes to the link in error mode, and error mode is set by link loss
  a_err_quiet :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      axs_err_mode |-> !axs_pck_rd_valid && !axs_pck_wr_valid);
  a_err_entry :
  assert property (@(posedge lclk) disable iff (!lrst_n) trn_link_lost |=> axs_err_mode);
  a_rsp_first :
  assert property (@(posedge lclk) disable iff (!lrst_n || axs_err_mode)
      upk_axs_rsp_valid && axs_upk_rsp_ready |->
      upk_axs_rsp_first == !cd_axs.u_rd.rsp_in_msg);
  a_slverr_mode :
  assert property (@(posedge lclk) disable iff (!lrst_n) axs_reg_slverr |-> axs_err_mode);

  // Internal queues never overflow
  // A pop takes the busy head of a list that holds it
  a_rd_pop_head :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_axs.u_rd.u_list.idl_pop_s1 |->
      cd_axs.u_rd.u_list.idl_nonempty[cd_axs.u_rd.u_list.idl_look_id_s1] &&
      cd_axs.u_rd.u_list.idl_busy[cd_axs.u_rd.u_list.idl_pop_tag] &&
      cd_axs.u_rd.u_tab.g_flops.ram_mem[cd_axs.u_rd.u_list.idl_pop_tag][7:0] == cd_axs.u_rd.u_list.idl_look_id_s1);
  a_wr_pop_head :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_axs.u_wr.u_list.idl_pop_s1 |->
      cd_axs.u_wr.u_list.idl_nonempty[cd_axs.u_wr.u_list.idl_look_id_s1] &&
      cd_axs.u_wr.u_list.idl_busy[cd_axs.u_wr.u_list.idl_pop_tag] &&
      cd_axs.u_wr.u_id_tab.g_flops.ram_mem[cd_axs.u_wr.u_list.idl_pop_tag] == cd_axs.u_wr.u_list.idl_look_id_s1);
  // The queue of writes waiting for WLAST never overflows, and a write has
  // its data exactly when the WLAST count has passed the AW count at its push
  logic [8:0] wr_aw_number[64];
  logic [63:0] wr_data_ref;

  always_ff @(posedge lclk) begin
    if (cd_axs.u_wr.wr_push) wr_aw_number[cd_axs.u_wr.wr_alloc_tag] <= cd_axs.u_wr.wr_aw_count;
  end

  always_comb begin
    for (int tag = 0; tag < 64; tag++) begin
      logic [8:0] lead;
      lead = cd_axs.u_wr.wr_wlast_count - wr_aw_number[tag];
      wr_data_ref[tag] = (lead != 9'd0) && !lead[8];
    end
  end

  a_pend_room :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_axs.u_wr.pend_push |-> cd_axs.u_wr.pend_ready);
  a_pend_pop :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_axs.u_wr.pend_pop |-> cd_axs.u_wr.pend_valid);
  a_wr_has_data :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      (cd_axs.u_wr.wr_tag_busy & cd_axs.u_wr.wr_has_data) ==
      (cd_axs.u_wr.wr_tag_busy & wr_data_ref));

  // The beat count and the read drain share the count RAM's read port
  a_cnt_read_port :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      !(cd_axs.u_rd.trk_count_s2 && cd_axs.u_rd.drn_state == 3'd4));
  a_msgq_room :
  assert property (@(posedge lclk) disable iff (!lrst_n)
      cd_axs.u_wr.u_stage.u_build.q_count + {2'd0, cd_axs.u_wr.u_stage.u_build.q_pushes} <= 4'd8);
  a_stage_count :
  assert property (@(posedge lclk) disable iff (!lrst_n) cd_axs.u_wr.u_stage.u_seg.stg_count <= 7'd64);

  // Cases worth seeing
  c_ar_link_down :
  cover property (@(posedge lclk) s_axi_arvalid && s_axi_arready && axs_err_mode);
  c_rd_table_full :
  cover property (@(posedge lclk) s_axi_arvalid && !cd_axs.u_rd.rd_alloc_ok);
  c_cnt_forward :
  cover property (@(posedge lclk) cd_axs.u_rd.cnt_valid_s3 && cd_axs.u_rd.cnt_fwd_valid &&
      cd_axs.u_rd.cnt_fwd_tag == cd_axs.u_rd.cnt_tag_s3);
  c_wr_table_full :
  cover property (@(posedge lclk) s_axi_awvalid && !cd_axs.u_wr.wr_alloc_ok);
  c_rd_limit :
  cover property (@(posedge lclk) s_axi_arvalid && rd_outstanding == 128);
  c_wr_limit :
  cover property (@(posedge lclk) s_axi_awvalid && wr_outstanding == 64);
  c_w_before_aw :
  cover property (@(posedge lclk) cd_axs.u_wr.wr_need_aw && cd_axs.u_wr.w_stage);
  c_side_slots :
  cover property (@(posedge lclk) cd_axs.u_wr.u_stage.desc_pop && cd_axs.u_wr.u_stage.dsc_side);
  c_slverr :
  cover property (@(posedge lclk) axs_reg_slverr);
  c_idle :
  cover property (@(posedge lclk) axs_pwr_idle && trn_link_up);

endmodule

bind cd_axs cd_axs_chk u_chk (.*);
