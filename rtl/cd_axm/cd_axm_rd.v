// AR issue on the manager port. Every AR message becomes one AR with all its
// fields. With the exclusive monitor on, an exclusive read waits until no
// other read is outstanding and holds later reads back until its RLAST, so
// every R beat in between belongs to it and can be turned into EXOKAY.

module cd_axm_rd (
    input  wire         lclk,
    input  wire         lrst_n,
    input  wire         axm_flush,
    input  wire         cfg_xmon_en,
    input  wire         upk_axm_rd_valid,
    input  wire [511:0] upk_axm_rd_data,
    input  wire [  2:0] upk_axm_rd_cnt,
    input  wire         upk_axm_rd_first,
    input  wire         upk_axm_rd_last,
    output wire         axm_upk_rd_ready,
    output wire [  7:0] m_axi_arid,
    output wire [ 47:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire [  3:0] m_axi_arqos,
    output wire [  3:0] m_axi_arregion,
    output wire [  7:0] m_axi_aruser,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire         rd_rlast_take,
    output wire         rd_excl_active,
    output wire         rd_set,
    output wire         rd_busy
);

  `include "cd_msg_defs.vh"

  localparam integer AR_W = 93;

  wire [   127:0] rd_hdr;
  wire            rd_excl;
  wire            rd_can_issue;
  wire            rd_take;
  wire            arq_in_ready;
  wire [AR_W-1:0] arq_in_data;
  wire            arq_out_valid;
  wire [AR_W-1:0] arq_out_data;
  wire [AR_W-1:0] arq_out_fields;
  wire [     1:0] arq_count_unused;
  reg  [     8:0] rd_outstanding;
  reg             rd_excl_q;
  wire            rd_unused;

  // Header decode
  assign rd_hdr = upk_axm_rd_data[127:0];
  assign rd_excl = cfg_xmon_en & rd_hdr[CD_AX_LOCK_BIT];
  assign rd_can_issue = arq_in_ready & ~rd_excl_q & (~rd_excl | (rd_outstanding == 9'd0));
  assign rd_take = upk_axm_rd_valid & rd_can_issue & ~axm_flush;
  assign axm_upk_rd_ready = axm_flush | rd_can_issue;

  assign arq_in_data = {
    rd_hdr[CD_AX_USER_LSB+:8],
    rd_hdr[CD_AX_REGION_LSB+:4],
    rd_hdr[CD_AX_QOS_LSB+:4],
    rd_hdr[CD_AX_PROT_LSB+:3],
    rd_hdr[CD_AX_CACHE_LSB+:4],
    rd_hdr[CD_AX_LOCK_BIT] & ~rd_excl,
    rd_hdr[CD_AX_BURST_LSB+:2],
    rd_hdr[CD_AX_SIZE_LSB+:3],
    rd_hdr[CD_AX_LEN_LSB+:8],
    rd_hdr[CD_AX_ADDR_LSB+:48],
    rd_hdr[CD_AX_ID_LSB+:8]
  };

  cd_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2)
  ) u_arq (
      .clk      (lclk),
      .rst_n    (lrst_n),
      .in_valid (rd_take),
      .in_ready (arq_in_ready),
      .in_data  (arq_in_data),
      .out_valid(arq_out_valid),
      .out_ready(m_axi_arready),
      .out_data (arq_out_data),
      .count    (arq_count_unused)
  );

  // The queue has no reset on its words, so the fields are zero while ARVALID
  // is low, to leave reset with known control outputs
  assign arq_out_fields = arq_out_data & {AR_W{arq_out_valid}};

  assign m_axi_arvalid  = arq_out_valid;
  assign m_axi_arid     = arq_out_fields[7:0];
  assign m_axi_araddr   = arq_out_fields[55:8];
  assign m_axi_arlen    = arq_out_fields[63:56];
  assign m_axi_arsize   = arq_out_fields[66:64];
  assign m_axi_arburst  = arq_out_fields[68:67];
  assign m_axi_arlock   = arq_out_fields[69];
  assign m_axi_arcache  = arq_out_fields[73:70];
  assign m_axi_arprot   = arq_out_fields[76:74];
  assign m_axi_arqos    = arq_out_fields[80:77];
  assign m_axi_arregion = arq_out_fields[84:81];
  assign m_axi_aruser   = arq_out_fields[92:85];

  // Outstanding reads and the exclusive read in flight
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rd_outstanding <= 9'd0;
      rd_excl_q      <= 1'b0;
    end else begin
      if (rd_take && !rd_rlast_take) begin
        rd_outstanding <= rd_outstanding + 9'd1;
      end else if (!rd_take && rd_rlast_take) begin
        rd_outstanding <= rd_outstanding - 9'd1;
      end
      if (rd_take && rd_excl) begin
        rd_excl_q <= 1'b1;
      end else if (rd_rlast_take) begin
        rd_excl_q <= 1'b0;
      end
    end
  end

  assign rd_set = rd_take & rd_excl;
  assign rd_excl_active = rd_excl_q;
  assign rd_busy = (rd_outstanding != 9'd0) | arq_out_valid;
  assign rd_unused = ^{upk_axm_rd_cnt, upk_axm_rd_first, upk_axm_rd_last, upk_axm_rd_data[511:128]};

endmodule
