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

// Link events per direction, counted by the lane monitors (index 0 A to B, 1 B to A)
localparam int LINK_AR = 0;
localparam int LINK_AW = 1;
localparam int LINK_WC = 2;
localparam int LINK_R = 3;
localparam int LINK_B = 4;
localparam int LINK_ST = 5;
localparam int LINK_RAW = 6;
localparam int LINK_LM_RELEASE = 7;
localparam int LINK_LM_WIDTH = 8;
localparam int LINK_ACK = 9;
localparam int LINK_NAK = 10;
localparam int LINK_CREDIT = 11;
localparam int LINK_STARVED = 12;
localparam int LINK_RECLAIM = 13;
localparam int LINK_LM_REPLAYED = 14;
localparam int LINK_NAK_DISCARD = 15;
localparam int LINK_EVENTS = 16;

function automatic int unsigned cover_link_count(bit from_b, int index);
  int unsigned starved = 0;
  if (from_b) begin
    for (int c = 0; c < 5; c++) starved += lane_ba.mon.starved_flits[c];
    case (index)
      LINK_AR: return lane_ba.mon.messages[1];
      LINK_AW: return lane_ba.mon.messages[2];
      LINK_WC: return lane_ba.mon.messages[3];
      LINK_R: return lane_ba.mon.messages[4];
      LINK_B: return lane_ba.mon.messages[5];
      LINK_ST: return lane_ba.mon.messages[6];
      LINK_RAW: return lane_ba.mon.messages[7];
      LINK_LM_RELEASE: return lane_ba.mon.release_lms;
      LINK_LM_WIDTH: return lane_ba.mon.lm_flits;
      LINK_ACK: return lane_ba.mon.control_flits - lane_ba.mon.naks;
      LINK_NAK: return lane_ba.mon.naks;
      LINK_CREDIT: return lane_ba.mon.control_credit_updates;
      LINK_STARVED: return starved;
      LINK_RECLAIM: return lane_ba.mon.reclaim_flits;
      LINK_LM_REPLAYED: return lane_ba.mon.lm_replayed;
      default: return lane_ba.mon.naks_into_discard;
    endcase
  end
  for (int c = 0; c < 5; c++) starved += lane_ab.mon.starved_flits[c];
  case (index)
    LINK_AR: return lane_ab.mon.messages[1];
    LINK_AW: return lane_ab.mon.messages[2];
    LINK_WC: return lane_ab.mon.messages[3];
    LINK_R: return lane_ab.mon.messages[4];
    LINK_B: return lane_ab.mon.messages[5];
    LINK_ST: return lane_ab.mon.messages[6];
    LINK_RAW: return lane_ab.mon.messages[7];
    LINK_LM_RELEASE: return lane_ab.mon.release_lms;
    LINK_LM_WIDTH: return lane_ab.mon.lm_flits;
    LINK_ACK: return lane_ab.mon.control_flits - lane_ab.mon.naks;
    LINK_NAK: return lane_ab.mon.naks;
    LINK_CREDIT: return lane_ab.mon.control_credit_updates;
    LINK_STARVED: return starved;
    LINK_RECLAIM: return lane_ab.mon.reclaim_flits;
    LINK_LM_REPLAYED: return lane_ab.mon.lm_replayed;
    default: return lane_ab.mon.naks_into_discard;
  endcase
endfunction

int unsigned cover_link_last[2][LINK_EVENTS];
logic [LINK_EVENTS-1:0] cover_link_ab = '0;
logic [LINK_EVENTS-1:0] cover_link_ba = '0;

// Width changes by old and new width, 0 x16, 1 x8, 2 x4
int unsigned cover_pair_last[2][3][3];
logic [8:0] cover_pair_ab = '0;
logic [8:0] cover_pair_ba = '0;

initial begin
  for (int d = 0; d < 2; d++) begin
    for (int n = 0; n < LINK_EVENTS; n++) cover_link_last[d][n] = 0;
    for (int w = 0; w < 3; w++) for (int v = 0; v < 3; v++) cover_pair_last[d][w][v] = 0;
  end
end

always @(posedge lclk) begin
  for (int d = 0; d < 2; d++) begin
    for (int n = 0; n < LINK_EVENTS; n++) begin
      automatic int unsigned count = cover_link_count(d[0], n);
      if (d == 0) cover_link_ab[n] <= count != cover_link_last[d][n];
      else cover_link_ba[n] <= count != cover_link_last[d][n];
      cover_link_last[d][n] = count;
    end
    for (int w = 0; w < 3; w++) begin
      for (int v = 0; v < 3; v++) begin
        automatic int unsigned count = d ? lane_ba.mon.width_pairs[w][v] : lane_ab.mon.width_pairs[w][v];
        if (d == 0) cover_pair_ab[3*w+v] <= count != cover_pair_last[d][w][v];
        else cover_pair_ba[3*w+v] <= count != cover_pair_last[d][w][v];
        cover_pair_last[d][w][v] = count;
      end
    end
  end
end

// A class starved at the sender when the receiver asks for a reclaim, then one of its messages
// after the sender's credit release. The release and the message travel in the sender's
// direction and the reclaim request in the other.
int cover_reclaim_step[2][5];
int unsigned cover_reclaim_seen[2] = '{0, 0};
int unsigned cover_release_seen[2] = '{0, 0};
longint unsigned cover_class_slots[2][5];
logic [4:0] cover_served_ab = '0;
logic [4:0] cover_served_ba = '0;

initial
  for (int d = 0; d < 2; d++)
    for (int c = 0; c < 5; c++) begin
      cover_reclaim_step[d][c] = 0;
      cover_class_slots[d][c] = 0;
    end

always @(posedge lclk) begin
  for (int d = 0; d < 2; d++) begin
    automatic int unsigned reclaims = d ? lane_ab.mon.reclaim_flits : lane_ba.mon.reclaim_flits;
    automatic int unsigned releases = d ? lane_ba.mon.release_lms : lane_ab.mon.release_lms;
    automatic logic [4:0] starved = d ? lane_ba.mon.starved : lane_ab.mon.starved;
    for (int c = 0; c < 5; c++) begin
      automatic longint unsigned slots = d ? lane_ba.mon.slots_sent[c] : lane_ab.mon.slots_sent[c];
      automatic bit served = 0;
      if (reclaims != cover_reclaim_seen[d] && starved[c]) cover_reclaim_step[d][c] = 1;
      else if (cover_reclaim_step[d][c] == 1 && releases != cover_release_seen[d])
        cover_reclaim_step[d][c] = 2;
      else if (cover_reclaim_step[d][c] == 2 && slots != cover_class_slots[d][c]) begin
        cover_reclaim_step[d][c] = 0;
        served = 1;
      end
      if (d == 0) cover_served_ab[c] <= served;
      else cover_served_ba[c] <= served;
      cover_class_slots[d][c] = slots;
    end
    cover_reclaim_seen[d] = reclaims;
    cover_release_seen[d] = releases;
  end
end

// CD_ERR_STS bits in the register reads the tests make on either die
function automatic bit cover_err_read(int bit_number);
  return (die_a.psel === 1'b1 && die_a.penable === 1'b1 && die_a.pready === 1'b1 &&
          die_a.pwrite === 1'b0 && die_a.paddr === CD_ERR_STS && die_a.prdata[bit_number] === 1'b1) ||
      (die_b.psel === 1'b1 && die_b.penable === 1'b1 && die_b.pready === 1'b1 &&
       die_b.pwrite === 1'b0 && die_b.paddr === CD_ERR_STS && die_b.prdata[bit_number] === 1'b1);
endfunction

function automatic bit reset_n_of(bit die_is_b);
  return die_is_b ? lrst_n_b === 1'b1 && arst_n_b === 1'b1 : lrst_n_a === 1'b1 && arst_n_a === 1'b1;
endfunction

// Power state of each die from its ports: ACTIVE while its transmitter is in data mode at P0,
// STANDBY at P1, SLEEP and OFF while a Q-Channel request is accepted and every lane of the die
// has reached P2, or P3 with the link domain unpowered. Training and DOWN are none of them,
// and P1 counts as STANDBY only after ACTIVE, because lanes may rest in P1 before training.
localparam int POWER_NONE = -1;
localparam int POWER_ACTIVE = 0;
localparam int POWER_STANDBY = 1;
localparam int POWER_SLEEP = 2;
localparam int POWER_OFF = 3;

function automatic int cover_die_power(bit die_is_b);
  logic [35:0] ack = die_is_b ? b_pwr_ack : a_pwr_ack;
  bit accepted = die_a.qacceptn === 1'b0 || die_b.qacceptn === 1'b0;
  bit powered = (die_is_b ? die_b.link_pwr_en : die_a.link_pwr_en) === 1'b1;
  int physical = die_is_b ? lane_ba.mon.logical_to_physical[0] : lane_ab.mon.logical_to_physical[0];
  bit data = die_is_b ? lane_ba.mon.lane_data[physical] : lane_ab.mon.lane_data[physical];
  if (accepted && ack === {18{2'd2}} && powered) return POWER_SLEEP;
  if (accepted && ack === {18{2'd3}} && !powered) return POWER_OFF;
  if (tx_power_state(die_is_b) == 1) return POWER_STANDBY;
  if (tx_power_state(die_is_b) == 0 && data) return POWER_ACTIVE;
  return POWER_NONE;
endfunction

int cover_power_known[2] = '{POWER_NONE, POWER_NONE};
logic [15:0] cover_power_move[2] = '{16'h0, 16'h0};

always @(posedge lclk) begin
  for (int d = 0; d < 2; d++) begin
    automatic int power = cover_die_power(d[0]);
    automatic logic [15:0] move = '0;
    if (!reset_n_of(d[0])) cover_power_known[d] = POWER_NONE;
    else if (power != POWER_NONE && (power != POWER_STANDBY ||
             cover_power_known[d] == POWER_ACTIVE || cover_power_known[d] == POWER_STANDBY)) begin
      if (cover_power_known[d] != POWER_NONE && power != cover_power_known[d])
        move[4*cover_power_known[d]+power] = 1'b1;
      cover_power_known[d] = power;
    end
    cover_power_move[d] <= move;
  end
end

// Exclusive writes at s_axi, in response order per ID: a pass returns EXOKAY, a fail OKAY
logic [63:0] cover_lock_bits[2][256];
int cover_lock_count[2][256];
bit cover_excl_passed = 0;
bit cover_excl_failed = 0;

initial
  for (int d = 0; d < 2; d++)
    for (int i = 0; i < 256; i++) begin
      cover_lock_bits[d][i] = '0;
      cover_lock_count[d][i] = 0;
    end

always @(posedge lclk) begin
  cover_excl_passed <= 0;
  cover_excl_failed <= 0;
  for (int d = 0; d < 2; d++) begin
    if (!reset_n_of(d[0])) begin
      for (int i = 0; i < 256; i++) cover_lock_count[d][i] = 0;
      continue;
    end
    if (cover_b_take[d]) begin
      automatic int id = int'(d ? die_b.s_axi_bid : die_a.s_axi_bid);
      automatic logic [1:0] resp = d ? die_b.s_axi_bresp : die_a.s_axi_bresp;
      if (cover_lock_count[d][id] > 0) begin
        if (cover_lock_bits[d][id][0] && resp == 2'b01) cover_excl_passed <= 1;
        if (cover_lock_bits[d][id][0] && resp == 2'b00) cover_excl_failed <= 1;
        cover_lock_bits[d][id] = cover_lock_bits[d][id] >> 1;
        cover_lock_count[d][id]--;
      end
    end
    if (cover_aw_take[d]) begin
      automatic int id = int'(d ? die_b.s_axi_awid : die_a.s_axi_awid);
      if (cover_lock_count[d][id] < 64) begin
        cover_lock_bits[d][id][cover_lock_count[d][id]] = d ? die_b.s_axi_awlock : die_a.s_axi_awlock;
        cover_lock_count[d][id]++;
      end
    end
  end
end

// A spare lane carries a logical lane, in either direction
function automatic bit cover_spare_used(int physical);
  for (int l = 0; l < 16; l++) begin
    if (l < lane_ab.mon.width && lane_ab.mon.logical_to_physical[l] == physical &&
        lane_ab.mon.lane_data[physical])
      return 1;
    if (l < lane_ba.mon.width && lane_ba.mon.logical_to_physical[l] == physical &&
        lane_ba.mon.lane_data[physical])
      return 1;
  end
  return 0;
endfunction

// Messages on the link
cover_msg_ar_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_AR]);
cover_msg_ar_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_AR]);
cover_msg_aw_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_AW]);
cover_msg_aw_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_AW]);
cover_msg_wc_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_WC]);
cover_msg_wc_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_WC]);
cover_msg_r_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_R]);
cover_msg_r_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_R]);
cover_msg_b_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_B]);
cover_msg_b_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_B]);
cover_msg_st_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_ST]);
cover_msg_st_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_ST]);
cover_msg_raw_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_RAW]);
cover_msg_raw_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_RAW]);
cover_msg_lm_release_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_LM_RELEASE]);
cover_msg_lm_release_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_LM_RELEASE]);
cover_msg_lm_width_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_LM_WIDTH]);
cover_msg_lm_width_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_LM_WIDTH]);

// Flit headers and control flits
cover_ctl_ack_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_ACK]);
cover_ctl_ack_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_ACK]);
cover_ctl_nak_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_NAK]);
cover_ctl_nak_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_NAK]);
cover_ctl_credit_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_CREDIT]);
cover_ctl_credit_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_CREDIT]);
cover_hdr_starved_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_STARVED]);
cover_hdr_starved_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_STARVED]);
cover_hdr_reclaim_ab :
cover property (@(posedge lclk) cover_link_ab[LINK_RECLAIM]);
cover_hdr_reclaim_ba :
cover property (@(posedge lclk) cover_link_ba[LINK_RECLAIM]);

// Each class starved, then served after a reclaim of the pool
cover_reclaim_rd :
cover property (@(posedge lclk) cover_served_ab[0] || cover_served_ba[0]);
cover_reclaim_wr :
cover property (@(posedge lclk) cover_served_ab[1] || cover_served_ba[1]);
cover_reclaim_rsp :
cover property (@(posedge lclk) cover_served_ab[2] || cover_served_ba[2]);
cover_reclaim_st :
cover property (@(posedge lclk) cover_served_ab[3] || cover_served_ba[3]);
cover_reclaim_raw :
cover property (@(posedge lclk) cover_served_ab[4] || cover_served_ba[4]);

// CD_ERR_STS bits read back set
cover_err_crc :
cover property (@(posedge lclk) cover_err_read(CD_ERR_CRC_BIT));
cover_err_retrain :
cover property (@(posedge lclk) cover_err_read(CD_ERR_RETRAIN_BIT));
cover_err_link_down :
cover property (@(posedge lclk) cover_err_read(CD_ERR_LINK_DOWN_BIT));
cover_err_proto :
cover property (@(posedge lclk) cover_err_read(CD_ERR_PROTO_BIT));
cover_err_sb :
cover property (@(posedge lclk) cover_err_read(CD_ERR_SB_BIT));
cover_err_cut_pkt :
cover property (@(posedge lclk) cover_err_read(CD_ERR_CUT_PKT_BIT));
cover_err_slverr :
cover property (@(posedge lclk) cover_err_read(CD_ERR_SLVERR_BIT));
cover_err_lane :
cover property (@(posedge lclk) cover_err_read(CD_ERR_LANE_BIT));

// Power transitions per die, indexed by 4 x old state + new state
cover_pwr_active_standby_a :
cover property (@(posedge lclk) cover_power_move[0][4*POWER_ACTIVE+POWER_STANDBY]);
cover_pwr_standby_active_a :
cover property (@(posedge lclk) cover_power_move[0][4*POWER_STANDBY+POWER_ACTIVE]);
cover_pwr_active_sleep_a :
cover property (@(posedge lclk) cover_power_move[0][4*POWER_ACTIVE+POWER_SLEEP]);
cover_pwr_standby_sleep_a :
cover property (@(posedge lclk) cover_power_move[0][4*POWER_STANDBY+POWER_SLEEP]);
cover_pwr_sleep_active_a :
cover property (@(posedge lclk) cover_power_move[0][4*POWER_SLEEP+POWER_ACTIVE]);
cover_pwr_active_off_a :
cover property (@(posedge lclk) cover_power_move[0][4*POWER_ACTIVE+POWER_OFF]);
cover_pwr_standby_off_a :
cover property (@(posedge lclk) cover_power_move[0][4*POWER_STANDBY+POWER_OFF]);
cover_pwr_off_active_a :
cover property (@(posedge lclk) cover_power_move[0][4*POWER_OFF+POWER_ACTIVE]);
cover_pwr_active_standby_b :
cover property (@(posedge lclk) cover_power_move[1][4*POWER_ACTIVE+POWER_STANDBY]);
cover_pwr_standby_active_b :
cover property (@(posedge lclk) cover_power_move[1][4*POWER_STANDBY+POWER_ACTIVE]);
cover_pwr_active_sleep_b :
cover property (@(posedge lclk) cover_power_move[1][4*POWER_ACTIVE+POWER_SLEEP]);
cover_pwr_standby_sleep_b :
cover property (@(posedge lclk) cover_power_move[1][4*POWER_STANDBY+POWER_SLEEP]);
cover_pwr_sleep_active_b :
cover property (@(posedge lclk) cover_power_move[1][4*POWER_SLEEP+POWER_ACTIVE]);
cover_pwr_active_off_b :
cover property (@(posedge lclk) cover_power_move[1][4*POWER_ACTIVE+POWER_OFF]);
cover_pwr_standby_off_b :
cover property (@(posedge lclk) cover_power_move[1][4*POWER_STANDBY+POWER_OFF]);
cover_pwr_off_active_b :
cover property (@(posedge lclk) cover_power_move[1][4*POWER_OFF+POWER_ACTIVE]);

// Width pairs per direction, indexed by 3 x old width + new width
cover_width_16_8_ab :
cover property (@(posedge lclk) cover_pair_ab[1]);
cover_width_16_4_ab :
cover property (@(posedge lclk) cover_pair_ab[2]);
cover_width_8_16_ab :
cover property (@(posedge lclk) cover_pair_ab[3]);
cover_width_8_4_ab :
cover property (@(posedge lclk) cover_pair_ab[5]);
cover_width_4_16_ab :
cover property (@(posedge lclk) cover_pair_ab[6]);
cover_width_4_8_ab :
cover property (@(posedge lclk) cover_pair_ab[7]);
cover_width_16_8_ba :
cover property (@(posedge lclk) cover_pair_ba[1]);
cover_width_16_4_ba :
cover property (@(posedge lclk) cover_pair_ba[2]);
cover_width_8_16_ba :
cover property (@(posedge lclk) cover_pair_ba[3]);
cover_width_8_4_ba :
cover property (@(posedge lclk) cover_pair_ba[5]);
cover_width_4_16_ba :
cover property (@(posedge lclk) cover_pair_ba[6]);
cover_width_4_8_ba :
cover property (@(posedge lclk) cover_pair_ba[7]);

// Retry and repair cases
cover_replay_lm :
cover property (@(posedge lclk) cover_link_ab[LINK_LM_REPLAYED] || cover_link_ba[LINK_LM_REPLAYED]);
cover_nak_discarding :
cover property (@(posedge lclk) cover_link_ab[LINK_NAK_DISCARD] || cover_link_ba[LINK_NAK_DISCARD]);
cover_spare_16 :
cover property (@(posedge lclk) cover_spare_used(16));
cover_spare_17 :
cover property (@(posedge lclk) cover_spare_used(17));
cover_excl_pass :
cover property (@(posedge lclk) cover_excl_passed);
cover_excl_fail :
cover property (@(posedge lclk) cover_excl_failed);
