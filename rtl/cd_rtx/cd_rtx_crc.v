// Flit CRC-32, 512 bits per cycle in two stages. The first beat of a half
// (flit beat 0 or 2) is taken whole and the second (beat 1 or 3) up to its CRC
// field, so both halves share one pair of XOR networks. Stage 1 registers eight
// partial parities per CRC bit, and stage 2 folds them with the first beat's
// sum; the caller registers crc_out_value. The second half continues the first
// CRC, so we carry the first result across 124 zero bytes with a constant
// matrix and fold it into the sum of beat 2.

module cd_rtx_crc (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         crc_en,
    input  wire         crc_in_valid,
    input  wire         crc_in_second,
    input  wire         crc_in_chain,
    input  wire [511:0] crc_in_data,
    output wire         crc_out_valid,
    output wire [ 31:0] crc_out_value
);

  `include "cd_rtx_crc_table.vh"

  localparam integer BEAT_W = 512;
  localparam integer CRC_W = 32;
  localparam integer GROUPS = 8;
  localparam integer GROUP_W = BEAT_W / GROUPS;
  localparam integer PART_W = CRC_W * GROUPS;

  wire [PART_W-1:0] crc_part_first;
  wire [PART_W-1:0] crc_part_second;
  wire [ CRC_W-1:0] crc_sum;
  wire [ CRC_W-1:0] crc_carry;

  reg  [PART_W-1:0] crc_part_s1;
  reg               crc_valid_s1;
  reg               crc_second_s1;
  reg               crc_chain_s1;
  reg  [ CRC_W-1:0] crc_first_s2;
  reg  [ CRC_W-1:0] crc_carry_s2;

  // Stage 1 partial parities
  genvar bit_idx;
  genvar group_idx;
  generate
    for (bit_idx = 0; bit_idx < CRC_W; bit_idx = bit_idx + 1) begin : g_bit
      for (group_idx = 0; group_idx < GROUPS; group_idx = group_idx + 1) begin : g_group
        assign crc_part_first[bit_idx*GROUPS+group_idx] =
            ^(crc_in_data[group_idx*GROUP_W+:GROUP_W] &
              CD_RTX_CRC_MASK_A[bit_idx*BEAT_W+group_idx*GROUP_W+:GROUP_W]);
        assign crc_part_second[bit_idx*GROUPS+group_idx] =
            ^(crc_in_data[group_idx*GROUP_W+:GROUP_W] &
              CD_RTX_CRC_MASK_B[bit_idx*BEAT_W+group_idx*GROUP_W+:GROUP_W]);
      end
      assign crc_sum[bit_idx]   = ^crc_part_s1[bit_idx*GROUPS+:GROUPS];
      assign crc_carry[bit_idx] = ^(crc_out_value & CD_RTX_CRC_CHAIN[bit_idx*CRC_W+:CRC_W]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_valid_s1  <= 1'b0;
      crc_second_s1 <= 1'b0;
      crc_chain_s1  <= 1'b0;
    end else if (crc_en) begin
      crc_valid_s1  <= crc_in_valid;
      crc_second_s1 <= crc_in_second;
      crc_chain_s1  <= crc_in_chain;
    end
  end

  always @(posedge clk) begin
    if (crc_en && crc_in_valid) begin
      crc_part_s1 <= crc_in_second ? crc_part_second : crc_part_first;
    end
  end

  // Stage 2 fold, first half carried into beat 2
  always @(posedge clk) begin
    if (crc_en && crc_valid_s1 && !crc_second_s1) begin
      crc_first_s2 <= crc_chain_s1 ? crc_sum ^ crc_carry_s2 : crc_sum;
    end
  end

  always @(posedge clk) begin
    if (crc_en && crc_out_valid && !crc_chain_s1) begin
      crc_carry_s2 <= crc_carry;
    end
  end

  assign crc_out_valid = crc_valid_s1 & crc_second_s1;
  assign crc_out_value = crc_first_s2 ^ crc_sum ^ CD_RTX_CRC_ZERO;

endmodule
