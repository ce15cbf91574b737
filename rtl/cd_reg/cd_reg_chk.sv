// Assertions for cd_reg

module cd_reg_chk #(
    parameter int MSG_W = 54
) (
    input logic             aclk,
    input logic             arst_n,
    input logic             psel,
    input logic             penable,
    input logic [     11:0] paddr,
    input logic             pwrite,
    input logic [     31:0] pwdata,
    input logic [     31:0] prdata,
    input logic             pready,
    input logic             pslverr,
    input logic             reg_sbd_valid,
    input logic [MSG_W-1:0] reg_sbd_msg,
    input logic             sbd_reg_ready,
    input logic             sbd_reg_valid,
    input logic [MSG_W-1:0] sbd_reg_msg,
    input logic             reg_sbd_ready,
    input logic             reg_in_take,
    input logic             reg_in_is_req,
    input logic             reg_rmt_in_valid,
    input logic             reg_cnt_issue_apb,
    input logic             reg_cnt_issue_rmt,
    input logic             reg_cnt_busy,
    input logic             reg_cnt_have,
    input logic             reg_cnt_rsp_valid,
    input logic             reg_go,
    input logic             reg_rmt_exec,
    input logic             reg_rsp_valid,
    input logic             sbd_reg_lost,
    input logic             sbd_reg_flush,
    input logic             reg_req_sent,
    input logic [     31:0] reg_rmt_ctrl
);

  // APB response only in the access phase, and quiet otherwise
  a_ready_in_access :
  assert property (@(posedge aclk) disable iff (!arst_n) pready |-> psel && penable);
  a_slverr_with_ready :
  assert property (@(posedge aclk) disable iff (!arst_n) pslverr |-> pready);
  a_rdata_zero :
  assert property (@(posedge aclk) disable iff (!arst_n) !pready |-> prdata == 32'd0);
  a_error_reads_zero :
  assert property (@(posedge aclk) disable iff (!arst_n) pslverr |-> prdata == 32'd0);

  // Requester side of APB, checked as an assumption on the environment
  a_apb_hold :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // Sideband handshakes, which the partner's RESET may cut short
  a_out_hold :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   reg_sbd_valid && !sbd_reg_ready && !sbd_reg_flush |=> reg_sbd_valid && $stable(
      reg_sbd_msg
  ));
  a_in_hold :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   sbd_reg_valid && !reg_sbd_ready && !sbd_reg_flush |=> sbd_reg_valid && $stable(
      sbd_reg_msg
  ));
  a_one_remote_request :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   reg_in_take && reg_in_is_req |-> !reg_rmt_in_valid);

  // Answers owed to the partner: one per request taken since its last RESET.
  // An answer handed over in the cycle of the RESET is dropped by cd_sbd.
  int  answers_owed;
  logic answer_out;

  assign answer_out = reg_sbd_valid && sbd_reg_ready && reg_sbd_msg[MSG_W-1-:6] == 6'h0F;

  always_ff @(posedge aclk or negedge arst_n) begin
    if (!arst_n) answers_owed <= 0;
    else if (sbd_reg_flush) answers_owed <= 0;
    else answers_owed <= answers_owed + int'(reg_in_take && reg_in_is_req) - int'(answer_out);
  end

  a_answer_owed :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   answer_out && !sbd_reg_flush |-> answers_owed > 0);
  c_answer_dropped :
  cover property (@(posedge aclk) disable iff (!arst_n) sbd_reg_flush && answers_owed > 0);

  // Counter read engine serves one read at a time
  a_issue_one :
  assert property (@(posedge aclk) disable iff (!arst_n) !(reg_cnt_issue_apb && reg_cnt_issue_rmt));
  a_issue_idle :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   reg_cnt_issue_apb || reg_cnt_issue_rmt |-> !reg_cnt_busy && !reg_cnt_have);
  a_response_expected :
  assert property (@(posedge aclk) disable iff (!arst_n) reg_cnt_rsp_valid |-> reg_cnt_busy);
  a_response_slot :
  assert property (@(posedge aclk) disable iff (!arst_n) reg_rmt_exec |-> !reg_rsp_valid);

  // The partner's RESET ends an access whose request had left, and only that
  a_lost_ends_access :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   sbd_reg_lost && reg_rmt_ctrl[31] && reg_req_sent &&
                   !(reg_in_take && sbd_reg_msg[MSG_W-1-:6] == 6'h0F) |=>
                   !reg_rmt_ctrl[31] && reg_rmt_ctrl[30]);
  a_lost_keeps_waiting :
  assert property (@(posedge aclk) disable iff (!arst_n)
                   sbd_reg_lost && reg_rmt_ctrl[31] && !reg_req_sent |=> reg_rmt_ctrl[31]);

  c_lost_access :
  cover property (@(posedge aclk) disable iff (!arst_n)
                  sbd_reg_lost && reg_rmt_ctrl[31] && reg_req_sent);

  c_apb_counter :
  cover property (@(posedge aclk) disable iff (!arst_n) reg_cnt_issue_apb);
  c_rmt_counter :
  cover property (@(posedge aclk) disable iff (!arst_n) reg_cnt_issue_rmt);
  c_go :
  cover property (@(posedge aclk) disable iff (!arst_n) reg_go);
  c_wait_state :
  cover property (@(posedge aclk) disable iff (!arst_n) psel && penable && !pready);

endmodule

bind cd_reg cd_reg_chk #(.MSG_W(MSG_W)) u_chk (.*);

// Assertions for the link half of cd_reg

module cd_reg_link_chk (
    input logic       lclk,
    input logic       rst_n,
    input logic       lnk_rst_n,
    input logic       link_run,
    input logic       link_down_evt,
    input logic       link_wake_valid,
    input logic       link_fec_end,
    input logic [2:0] link_lstate_prev,
    input logic       link_clk_en,
    input logic       link_disable_rise,
    input logic       link_train_want,
    input logic       link_disable_want,
    input logic       cfg_train,
    input logic       cfg_disable
);

  // The link-running flag falls two lclk edges into a link reset, and while
  // it is low no multi-bit input is taken
  a_run_falls :
  assert property (@(posedge lclk) disable iff (!rst_n) !lnk_rst_n |-> ##2 !link_run);
  a_masked :
  assert property (@(posedge lclk) disable iff (!rst_n)
                   !link_run |-> !link_down_evt && !link_wake_valid && !link_fec_end);
  a_state_down :
  assert property (@(posedge lclk) disable iff (!rst_n) !link_run |=> link_lstate_prev == 3'd0);

  c_link_reset :
  cover property (@(posedge lclk) disable iff (!rst_n) $fell(link_run));

  // cd_trn's edge detectors on the gated clock, which samples exactly when
  // link_clk_en is high at the lclk edge
  logic core_train_q;
  logic core_disable_q;

  always_ff @(posedge lclk or negedge lnk_rst_n) begin
    if (!lnk_rst_n) begin
      core_train_q   <= 1'b0;
      core_disable_q <= 1'b0;
    end else if (link_clk_en) begin
      core_train_q   <= cfg_train;
      core_disable_q <= cfg_disable;
    end
  end

  // TRAIN held while the gate is closed, taken once as a rising edge, then
  // dropped. A DISABLE written meanwhile may drop it untaken.
  a_train_held :
  assert property (@(posedge lclk) disable iff (!rst_n || !lnk_rst_n)
                   cfg_train && !link_clk_en && !link_disable_rise |=> cfg_train);
  a_train_edge :
  assert property (@(posedge lclk) disable iff (!rst_n || !lnk_rst_n)
                   cfg_train && link_clk_en |-> !core_train_q);
  a_train_dropped :
  assert property (@(posedge lclk) disable iff (!rst_n || !lnk_rst_n)
                   cfg_train && link_clk_en |=> !cfg_train);
  a_train_after_disable :
  assert property (@(posedge lclk) disable iff (!rst_n || !lnk_rst_n)
                   cfg_train |-> !link_disable_want);

  // The same for a DISABLE not yet taken
  a_disable_held :
  assert property (@(posedge lclk) disable iff (!rst_n || !lnk_rst_n)
                   link_disable_want && cfg_disable && !link_clk_en |=> cfg_disable);
  a_disable_edge :
  assert property (@(posedge lclk) disable iff (!rst_n || !lnk_rst_n)
                   link_disable_want && cfg_disable && link_clk_en |-> !core_disable_q);

  c_train_held :
  cover property (@(posedge lclk) disable iff (!rst_n || !lnk_rst_n)
                  cfg_train && !link_clk_en);
  c_disable_held :
  cover property (@(posedge lclk) disable iff (!rst_n || !lnk_rst_n)
                  link_disable_want && cfg_disable && !link_clk_en);
  c_train_behind_disable :
  cover property (@(posedge lclk) disable iff (!rst_n || !lnk_rst_n)
                  link_train_want && link_disable_want);

endmodule

bind cd_reg_link cd_reg_link_chk u_chk (.*);
