// Cover points of the test plan, included in tb_top after the tests

// Handshakes at the local ports of either die
wire [1:0] cover_aw_take = {
  die_b.s_axi_awvalid === 1'b1 && die_b.s_axi_awready === 1'b1,
  die_a.s_axi_awvalid === 1'b1 && die_a.s_axi_awready === 1'b1
} & {2{ref_on}};
wire [1:0] cover_ar_take = {
  die_b.s_axi_arvalid === 1'b1 && die_b.s_axi_arready === 1'b1,
  die_a.s_axi_arvalid === 1'b1 && die_a.s_axi_arready === 1'b1
} & {2{ref_on}};
wire [1:0] cover_w_take = {
  die_b.s_axi_wvalid === 1'b1 && die_b.s_axi_wready === 1'b1,
  die_a.s_axi_wvalid === 1'b1 && die_a.s_axi_wready === 1'b1
} & {2{ref_on}};
wire [1:0] cover_b_take = {
  die_b.s_axi_bvalid === 1'b1 && die_b.s_axi_bready === 1'b1,
  die_a.s_axi_bvalid === 1'b1 && die_a.s_axi_bready === 1'b1
} & {2{ref_on}};
wire [1:0] cover_rlast_take = {
  die_b.s_axi_rvalid === 1'b1 && die_b.s_axi_rready === 1'b1 && die_b.s_axi_rlast === 1'b1,
  die_a.s_axi_rvalid === 1'b1 && die_a.s_axi_rready === 1'b1 && die_a.s_axi_rlast === 1'b1
} & {2{ref_on}};
wire [1:0] cover_beat_take = {
  die_b.s_axis_tvalid === 1'b1 && die_b.s_axis_tready === 1'b1,
  die_a.s_axis_tvalid === 1'b1 && die_a.s_axis_tready === 1'b1
} & {2{ref_on}};

function automatic bit cover_burst(int burst);
  return (cover_aw_take[0] && die_a.s_axi_awburst == 2'(burst)) ||
      (cover_aw_take[1] && die_b.s_axi_awburst == 2'(burst)) ||
      (cover_ar_take[0] && die_a.s_axi_arburst == 2'(burst)) ||
      (cover_ar_take[1] && die_b.s_axi_arburst == 2'(burst));
endfunction

function automatic bit cover_size(int size);
  return (cover_aw_take[0] && die_a.s_axi_awsize == 3'(size)) ||
      (cover_aw_take[1] && die_b.s_axi_awsize == 3'(size)) ||
      (cover_ar_take[0] && die_a.s_axi_arsize == 3'(size)) ||
      (cover_ar_take[1] && die_b.s_axi_arsize == 3'(size));
endfunction

function automatic bit cover_sparse(logic [63:0] keep);
  return keep != '0 && (keep & (keep + 64'd1)) != '0;
endfunction

function automatic bit cover_partial(logic [63:0] strobe);
  return strobe != '0 && strobe != '1;
endfunction

// Per-die history
int cover_reads_open[2] = '{0, 0};
int cover_b_while_rready_low[2] = '{0, 0};
int cover_r_while_bready_low[2] = '{0, 0};
logic [7:0] cover_last_tid[2];
bit cover_tid_open[2] = '{0, 0};
bit cover_interleave = 0;
int cover_power_last[2] = '{0, 0};
longint unsigned cover_wake_cycle[2] = '{0, 0};
bit cover_wake[2] = '{0, 0};
bit cover_woke_both = 0;
longint unsigned cover_traffic_cycle = 0;
int unsigned cover_lm_seen = 0;
longint unsigned cover_lm_cycle = 0;
bit cover_fail_in_width = 0;
bit cover_spare = 0;
int unsigned cover_naks = 0;
int unsigned cover_replays = 0;
int unsigned cover_controls = 0;
int unsigned cover_controls_damaged = 0;
int unsigned cover_width_changes = 0;
bit cover_new_nak = 0;
bit cover_new_replay = 0;
bit cover_new_control = 0;
bit cover_new_control_damaged = 0;
bit cover_new_width_change = 0;
int unsigned cover_accept_cycles[2] = '{0, 0};
bit cover_accept_unpowered[2] = '{0, 0};
bit cover_left_sleep = 0;
bit cover_left_off = 0;

always @(posedge lclk) begin
  logic rready[2];
  logic bready[2];
  logic reset_n[2];
  bit lane_dies;
  int power;
  rready = '{die_a.s_axi_rready === 1'b1, die_b.s_axi_rready === 1'b1};
  bready = '{die_a.s_axi_bready === 1'b1, die_b.s_axi_bready === 1'b1};
  reset_n = '{lrst_n_a === 1'b1 && arst_n_a === 1'b1, lrst_n_b === 1'b1 && arst_n_b === 1'b1};
  cover_interleave <= 0;
  cover_woke_both <= 0;
  cover_left_sleep <= 0;
  cover_left_off <= 0;

  for (int d = 0; d < 2; d++) begin
    automatic logic [7:0] tid = d ? die_b.s_axis_tid : die_a.s_axis_tid;
    automatic logic last = d ? die_b.s_axis_tlast : die_a.s_axis_tlast;

    // Reads outstanding at s_axi
    if (!reset_n[d]) cover_reads_open[d] = 0;
    else cover_reads_open[d] += int'(cover_ar_take[d]) - int'(cover_rlast_take[d]);

    // Responses of one kind while the other's ready is held low
    if (rready[d]) cover_b_while_rready_low[d] = 0;
    else cover_b_while_rready_low[d] += int'(cover_b_take[d]);
    if (bready[d]) cover_r_while_bready_low[d] = 0;
    else cover_r_while_bready_low[d] += int'(cover_rlast_take[d]);

    // A beat of another TID while a packet is open
    if (cover_beat_take[d]) begin
      if (cover_tid_open[d] && tid != cover_last_tid[d]) cover_interleave <= 1;
      cover_last_tid[d] = tid;
      cover_tid_open[d] = !last;
    end
    if (!reset_n[d]) cover_tid_open[d] = 0;

    // Q-Channel accept ends, in SLEEP when the link domain stayed powered
    if ((d ? die_b.qreqn : die_a.qreqn) === 1'b0 && (d ? die_b.qacceptn : die_a.qacceptn) === 1'b0)
    begin
      cover_accept_cycles[d]++;
      if ((d ? die_b.link_pwr_en : die_a.link_pwr_en) === 1'b0) cover_accept_unpowered[d] = 1;
    end else begin
      if (cover_accept_cycles[d] > 0 && !cover_accept_unpowered[d]) cover_left_sleep <= 1;
      if (cover_accept_cycles[d] > 0 && cover_accept_unpowered[d]) cover_left_off <= 1;
      cover_accept_cycles[d] = 0;
      cover_accept_unpowered[d] = 0;
    end

    // Transmitter leaves STANDBY
    power = tx_power_state(d);
    cover_wake[d] <= cover_power_last[d] == 1 && power == 0;
    if (cover_power_last[d] == 1 && power == 0) cover_wake_cycle[d] = lclk_cycle;
    cover_power_last[d] = power;
  end
  if (cover_wake_cycle[0] != 0 && cover_wake_cycle[1] != 0 &&
      (cover_wake_cycle[0] == lclk_cycle || cover_wake_cycle[1] == lclk_cycle) &&
      (cover_wake_cycle[0] > cover_wake_cycle[1] ? cover_wake_cycle[0] - cover_wake_cycle[1]
                                                 : cover_wake_cycle[1] - cover_wake_cycle[0]) <= 8)
    cover_woke_both <= 1;

  if (cover_aw_take != 0 || cover_ar_take != 0 || cover_beat_take != 0)
    cover_traffic_cycle = lclk_cycle;

  // Lane events from the monitors
  cover_new_nak <= lane_ab.mon.naks + lane_ba.mon.naks != cover_naks;
  cover_naks = lane_ab.mon.naks + lane_ba.mon.naks;
  cover_new_replay <= lane_ab.mon.replays + lane_ba.mon.replays != cover_replays;
  cover_replays = lane_ab.mon.replays + lane_ba.mon.replays;
  cover_new_control <= lane_ab.mon.control_flits + lane_ba.mon.control_flits != cover_controls;
  cover_controls = lane_ab.mon.control_flits + lane_ba.mon.control_flits;
  cover_new_control_damaged <= lane_ab.mon.corrupted_kind[2] + lane_ba.mon.corrupted_kind[2] !=
      cover_controls_damaged;
  cover_controls_damaged = lane_ab.mon.corrupted_kind[2] + lane_ba.mon.corrupted_kind[2];
  cover_new_width_change <= lane_ab.mon.width_changes + lane_ba.mon.width_changes !=
      cover_width_changes;
  cover_width_changes = lane_ab.mon.width_changes + lane_ba.mon.width_changes;

  // A lane of A fails shortly after a width LM
  if (lane_ab.mon.lm_flits != cover_lm_seen) cover_lm_cycle = lclk_cycle;
  cover_lm_seen = lane_ab.mon.lm_flits;
  lane_dies = lane_ab.fail_lane >= 0 && longint'(lane_ab.cycle) == lane_ab.fail_cycle;
  for (int p = 0; p < 18; p++) if (longint'(lane_ab.cycle) == lane_ab.dead_from[p]) lane_dies = 1;
  cover_fail_in_width <= lane_dies && cover_lm_cycle != 0 && lclk_cycle - cover_lm_cycle <= 64;

  // A spare lane carries a logical lane
  cover_spare <= 0;
  for (int l = 0; l < 16; l++)
    if (l < lane_ab.mon.width && lane_ab.mon.lane_data[lane_ab.mon.logical_to_physical[l]] &&
        lane_ab.mon.logical_to_physical[l] >= 16)
      cover_spare <= 1;
end

// Reset of one domain alone with traffic in the last 2,000 cycles
function automatic bit cover_reset_alone(logic fall, logic others);
  return fall && others && lclk_cycle > 100 && lclk_cycle - cover_traffic_cycle < 2000;
endfunction

logic [3:0] cover_resets_before = 4'hF;
always @(posedge lclk) cover_resets_before <= {arst_n_b, lrst_n_b, arst_n_a, lrst_n_a};

// AXI
cover_burst_fixed :
cover property (@(posedge lclk) cover_burst(0));
cover_burst_incr :
cover property (@(posedge lclk) cover_burst(1));
cover_burst_wrap :
cover property (@(posedge lclk) cover_burst(2));
cover_size_1 :
cover property (@(posedge lclk) cover_size(0));
cover_size_2 :
cover property (@(posedge lclk) cover_size(1));
cover_size_4 :
cover property (@(posedge lclk) cover_size(2));
cover_size_8 :
cover property (@(posedge lclk) cover_size(3));
cover_size_16 :
cover property (@(posedge lclk) cover_size(4));
cover_size_32 :
cover property (@(posedge lclk) cover_size(5));
cover_size_64 :
cover property (@(posedge lclk) cover_size(6));
cover_read_256 :
cover property (@(posedge lclk)
  (cover_ar_take[0] && die_a.s_axi_arlen == 8'd255) ||
  (cover_ar_take[1] && die_b.s_axi_arlen == 8'd255));
cover_write_64 :
cover property (@(posedge lclk)
  (cover_aw_take[0] && die_a.s_axi_awlen == 8'd63) ||
  (cover_aw_take[1] && die_b.s_axi_awlen == 8'd63));
cover_partial_strobe :
cover property (@(posedge lclk)
  (cover_w_take[0] && cover_partial(die_a.s_axi_wstrb)) ||
  (cover_w_take[1] && cover_partial(die_b.s_axi_wstrb)));
cover_reads_128 :
cover property (@(posedge lclk) cover_reads_open[0] >= 128 || cover_reads_open[1] >= 128);
cover_b_rready_held :
cover property (@(posedge lclk)
  cover_b_while_rready_low[0] >= 64 || cover_b_while_rready_low[1] >= 64);
cover_r_bready_held :
cover property (@(posedge lclk)
  cover_r_while_bready_low[0] >= 64 || cover_r_while_bready_low[1] >= 64);

// Stream
cover_sparse_tkeep :
cover property (@(posedge lclk)
  (cover_beat_take[0] && cover_sparse(die_a.s_axis_tkeep)) ||
  (cover_beat_take[1] && cover_sparse(die_b.s_axis_tkeep)));
cover_tid_interleave :
cover property (@(posedge lclk) cover_interleave);

// Link
cover_nak :
cover property (@(posedge lclk) cover_new_nak);
cover_replay :
cover property (@(posedge lclk) cover_new_replay);
cover_replay_wrap :
cover property (@(posedge lclk) lane_ab.mon.replay_wrapped || lane_ba.mon.replay_wrapped);
cover_control_flit :
cover property (@(posedge lclk) cover_new_control);
cover_control_damaged :
cover property (@(posedge lclk) cover_new_control_damaged);
cover_spare_lane :
cover property (@(posedge lclk) cover_spare);
cover_width_change :
cover property (@(posedge lclk) cover_new_width_change);
cover_lane_fail_width :
cover property (@(posedge lclk) cover_fail_in_width);

// Power
cover_standby_a :
cover property (@(posedge lclk) ref_on && tx_power_state(0) == 1);
cover_standby_b :
cover property (@(posedge lclk) ref_on && tx_power_state(1) == 1);
cover_wake_a :
cover property (@(posedge lclk) cover_wake[0]);
cover_wake_b :
cover property (@(posedge lclk) cover_wake[1]);
cover_wake_both :
cover property (@(posedge lclk) cover_woke_both);
cover_qaccept_sleep :
cover property (@(posedge lclk) cover_left_sleep);
cover_qaccept_off :
cover property (@(posedge lclk) cover_left_off);
cover_qdeny :
cover property (@(posedge lclk)
  (die_a.qreqn === 1'b0 && die_a.qdeny === 1'b1) || (die_b.qreqn === 1'b0 && die_b.qdeny === 1'b1));

// Resets
cover_reset_link_a :
cover property (@(posedge lclk) cover_reset_alone(
  cover_resets_before[0] && !lrst_n_a, arst_n_a && lrst_n_b && arst_n_b));
cover_reset_aux_a :
cover property (@(posedge lclk) cover_reset_alone(
  cover_resets_before[1] && !arst_n_a, lrst_n_a && lrst_n_b && arst_n_b));
cover_reset_link_b :
cover property (@(posedge lclk) cover_reset_alone(
  cover_resets_before[2] && !lrst_n_b, lrst_n_a && arst_n_a && arst_n_b));
cover_reset_aux_b :
cover property (@(posedge lclk) cover_reset_alone(
  cover_resets_before[3] && !arst_n_b, lrst_n_a && arst_n_a && lrst_n_b));
