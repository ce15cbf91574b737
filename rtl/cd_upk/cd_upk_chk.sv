// Assertions and cover points for cd_upk

module cd_upk_chk (
    input wire          lclk,
    input wire          lrst_n,
    input wire          rtx_upk_valid,
    input wire [   1:0] rtx_upk_beat,
    input wire [   4:0] upk_out_valid,
    input wire [   4:0] upk_out_ready,
    input wire [   4:0] upk_out_first,
    input wire [   4:0] upk_out_last,
    input wire [  14:0] upk_out_cnt,
    input wire [2559:0] upk_out_data,
    input wire          upk_axs_b_valid,
    input wire          axs_upk_b_ready,
    input wire [   7:0] upk_axs_b_id,
    input wire [   1:0] upk_axs_b_resp,
    input wire [   7:0] upk_axs_b_user,
    input wire [   4:0] upk_crd_row_free,
    input wire          upk_wq_valid,
    input wire [   4:0] upk_pend_zero,
    input wire [  19:0] upk_rdr_occ,
    input wire [   9:0] upk_stg_fill,
    input wire [   9:0] upk_prs_fill,
    input wire          upk_reg_proto_err,
    input wire          trn_link_init,
    input wire          upk_pwr_idle
);

  localparam int CLASSES = 5;
  localparam int CLASS_RSP = 2;
  localparam int CLASS_RAW = 4;

  default clocking cb @(posedge lclk);
  endclocking
  default disable iff (!lrst_n || trn_link_init);

  // Fill copy for the buffer
  a_fill_copy :
  assert property (disable iff (!lrst_n) upk_stg_fill == upk_prs_fill);

  // Input framing: four beats on consecutive cycles
  a_beat_seq :
  assert property (rtx_upk_valid && rtx_upk_beat != 2'd3 |=> rtx_upk_valid && rtx_upk_beat == $past(
      rtx_upk_beat
  ) + 2'd1);
  a_beat_start :
  assert property (rtx_upk_valid && rtx_upk_beat != 2'd0 |-> $past(rtx_upk_valid));

  // Message beat interfaces
  for (genvar c = 0; c < CLASSES; c++) begin : g_cls
    a_valid_held :
    assert property (upk_out_valid[c] && !upk_out_ready[c] |=> upk_out_valid[c]);
    a_data_stable :
    assert property (upk_out_valid[c] && !upk_out_ready[c] |=> $stable(
        upk_out_data[c*512+:512]
    ) && $stable(
        upk_out_cnt[c*3+:3]
    ) && $stable(
        upk_out_first[c]
    ) && $stable(
        upk_out_last[c]
    ));
    a_cnt_range :
    assert property (upk_out_valid[c] |-> upk_out_cnt[c*3+:3] >= 3'd1 &&
                     upk_out_cnt[c*3+:3] <= 3'd4);
    a_first_alone :
    assert property (upk_out_valid[c] && upk_out_first[c] |-> upk_out_cnt[c*3+:3] == ((c == CLASS_RSP || c == CLASS_RAW) ? 3'd4 : 3'd1));
    a_occ_bound :
    assert property (upk_rdr_occ[c*4+:4] <= 4'd8);

    // New slots must fit in the ring, and come from one source
    a_ring_fit :
    assert property ({1'b0, upk_rdr_occ[c*4+:4]} + {2'b00, u_buf.buf_in_cnt[c*3+:3]} <= 5'd8);
    a_one_source :
    assert property (!(u_buf.wq_take[c] && u_buf.stg_take[c]) &&
                     !((u_buf.wq_take[c] || u_buf.stg_take[c]) &&
                       u_buf.buf_rd_busy_q && u_buf.buf_rd_cls_q == c));
    a_rd_single :
    assert property (c != 0 || !upk_out_valid[c] || upk_out_cnt[c*3+:3] == 3'd1);

    c_stall :
    cover property (upk_out_valid[c] && !upk_out_ready[c]);
    c_deliver :
    cover property (upk_out_valid[c] && upk_out_ready[c] && upk_out_last[c]);
    c_multi :
    cover property (upk_out_valid[c] && upk_out_ready[c] && upk_out_first[c] && !upk_out_last[c]);
    c_stg_partial :
    cover property (upk_stg_fill[c*2+:2] == 2'd3 && !upk_pend_zero[c]);
  end

  // B responses
  a_b_held :
  assert property (upk_axs_b_valid && !axs_upk_b_ready |=> upk_axs_b_valid);
  a_b_stable :
  assert property (upk_axs_b_valid && !axs_upk_b_ready |=> $stable(
      upk_axs_b_id
  ) && $stable(
      upk_axs_b_resp
  ) && $stable(
      upk_axs_b_user
  ));

  // Rows: at most one freed a cycle, since there is one read port
  a_one_free :
  assert property ($onehot0(upk_crd_row_free));

  // Write queue never overflows
  a_wq_bound :
  assert property (u_prs.wq_wr_ptr_q - u_prs.wq_rd_ptr_q <= 3'd4);
  a_alloc_ok :
  assert property (upk_wq_valid |-> u_buf.alloc_ok);
  c_wq_full :
  cover property (u_prs.wq_wr_ptr_q - u_prs.wq_rd_ptr_q == 3'd4);
  c_wq_multi :
  cover property (u_prs.wq_pushes >= 3'd2);

  // Staging bypass and errors
  c_stg_take :
  cover property (|u_buf.stg_take);
  c_proto :
  cover property (upk_reg_proto_err);
  c_idle :
  cover property (upk_pwr_idle);

  // The B queue holds at most 64 responses, and so at most 64 entries
  a_bq_bound :
  assert property (u_bq.bq_rsp_cnt_q <= 7'd64);
  a_bq_entries :
  assert property (u_bq.bq_unread_q <= u_bq.bq_rsp_cnt_q);
  c_bq_full :
  cover property (u_bq.bq_rsp_cnt_q == 7'd64);

endmodule

bind cd_upk cd_upk_chk u_chk (
    .lclk             (lclk),
    .lrst_n           (lrst_n),
    .rtx_upk_valid    (rtx_upk_valid),
    .rtx_upk_beat     (rtx_upk_beat),
    .upk_out_valid    (upk_out_valid),
    .upk_out_ready    (upk_out_ready),
    .upk_out_first    (upk_out_first),
    .upk_out_last     (upk_out_last),
    .upk_out_cnt      (upk_out_cnt),
    .upk_out_data     (upk_out_data),
    .upk_axs_b_valid  (upk_axs_b_valid),
    .axs_upk_b_ready  (axs_upk_b_ready),
    .upk_axs_b_id     (upk_axs_b_id),
    .upk_axs_b_resp   (upk_axs_b_resp),
    .upk_axs_b_user   (upk_axs_b_user),
    .upk_crd_row_free (upk_crd_row_free),
    .upk_wq_valid     (upk_wq_valid),
    .upk_pend_zero    (upk_pend_zero),
    .upk_rdr_occ      (upk_rdr_occ),
    .upk_stg_fill     (upk_stg_fill),
    .upk_prs_fill     (u_prs.prs_fill_q),
    .upk_reg_proto_err(upk_reg_proto_err),
    .trn_link_init    (trn_link_init),
    .upk_pwr_idle     (upk_pwr_idle)
);
