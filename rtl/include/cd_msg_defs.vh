// Message opcodes, classes and header slot fields

// Classes
localparam integer CD_NUM_CLASSES = 5;
localparam integer CD_CLASS_W = 3;
localparam [2:0] CD_CLASS_RD = 3'd0;
localparam [2:0] CD_CLASS_WR = 3'd1;
localparam [2:0] CD_CLASS_RSP = 3'd2;
localparam [2:0] CD_CLASS_ST = 3'd3;
localparam [2:0] CD_CLASS_RAW = 3'd4;

// Opcodes (header slot byte 0)
localparam [7:0] CD_OP_NONE = 8'h00;
localparam [7:0] CD_OP_AR = 8'h01;
localparam [7:0] CD_OP_AW = 8'h02;
localparam [7:0] CD_OP_WC = 8'h03;
localparam [7:0] CD_OP_R = 8'h04;
localparam [7:0] CD_OP_B = 8'h05;
localparam [7:0] CD_OP_ST = 8'h06;
localparam [7:0] CD_OP_RAW = 8'h07;
localparam [7:0] CD_OP_LM = 8'h08;

// Message lengths in slots
localparam integer CD_MSG_LEN_W = 7;
localparam integer CD_SEG_BEATS_MAX = 16;
localparam integer CD_R_BEATS_MAX = 16;
localparam integer CD_R_SEGS_MAX = 4;
localparam integer CD_B_PER_SLOT = 4;
localparam integer CD_RAW_SLOTS = 17;

// AXI side widths
localparam integer CD_AXI_ID_W = 8;
localparam integer CD_AXI_ADDR_W = 48;
localparam integer CD_AXI_DATA_W = 512;
localparam integer CD_AXI_STRB_W = 64;
localparam integer CD_AXI_USER_W = 8;
localparam integer CD_AXIS_ID_W = 8;
localparam integer CD_AXIS_DEST_W = 8;
localparam integer CD_AXIS_USER_W = 8;

// AR and AW header, shared request fields
localparam integer CD_AX_ID_LSB = 8;
localparam integer CD_AX_ADDR_LSB = 16;
localparam integer CD_AX_LEN_LSB = 64;
localparam integer CD_AX_SIZE_LSB = 72;
localparam integer CD_AX_BURST_LSB = 75;
localparam integer CD_AX_LOCK_BIT = 77;
localparam integer CD_AX_CACHE_LSB = 78;
localparam integer CD_AX_PROT_LSB = 82;
localparam integer CD_AX_QOS_LSB = 85;
localparam integer CD_AX_REGION_LSB = 89;
localparam integer CD_AX_USER_LSB = 93;

// AW segment fields
localparam integer CD_AW_BEATS_LSB = 101;
localparam integer CD_AW_SIDE_BIT = 105;
localparam integer CD_AW_LAST_BIT = 106;
localparam integer CD_AW_WUSER_LSB = 107;

// WC header
localparam integer CD_WC_BEATS_LSB = 8;
localparam integer CD_WC_SIDE_BIT = 12;
localparam integer CD_WC_LAST_BIT = 13;
localparam integer CD_WC_WUSER_LSB = 14;

// R header, up to four segment descriptors
localparam integer CD_R_NSEG_LSB = 8;
localparam integer CD_R_SEG_LSB = 10;
localparam integer CD_R_SEG_W = 24;
localparam integer CD_RSEG_ID_LSB = 0;
localparam integer CD_RSEG_RESP_LSB = 8;
localparam integer CD_RSEG_USER_LSB = 10;
localparam integer CD_RSEG_BEATS_LSB = 18;
localparam integer CD_RSEG_LAST_BIT = 22;

// B slot, up to four responses
localparam integer CD_B_NRSP_LSB = 8;
localparam integer CD_B_RSP_LSB = 10;
localparam integer CD_B_RSP_W = 20;
localparam integer CD_BRSP_ID_LSB = 0;
localparam integer CD_BRSP_RESP_LSB = 8;
localparam integer CD_BRSP_USER_LSB = 10;

// ST header
localparam integer CD_ST_TID_LSB = 8;
localparam integer CD_ST_TDEST_LSB = 16;
localparam integer CD_ST_TUSER_LSB = 24;
localparam integer CD_ST_BEATS_LSB = 32;
localparam integer CD_ST_SIDE_BIT = 36;
localparam integer CD_ST_LAST_BIT = 37;

// LM header
localparam integer CD_LM_SUB_LSB = 8;
localparam [7:0] CD_LM_CRD_RELEASE = 8'h01;
localparam [7:0] CD_LM_WIDTH = 8'h02;
localparam integer CD_LM_REL_LSB = 16;
localparam integer CD_LM_WIDTH_LSB = 16;
localparam integer CD_LM_EPOCH_LSB = 24;

// Credits, in 64-byte rows of four slots
localparam integer CD_CRD_W = 8;
localparam integer CD_CRD_SLOT_W = 10;

// Largest message of each class, RD to RAW, in slots and in rows
localparam integer CD_LARGEST_RD_SLOTS = 1;
localparam integer CD_LARGEST_WR_SLOTS = 73;
localparam integer CD_LARGEST_RSP_SLOTS = 65;
localparam integer CD_LARGEST_ST_SLOTS = 73;
localparam integer CD_LARGEST_RAW_SLOTS = CD_RAW_SLOTS;
localparam [CD_NUM_CLASSES*CD_CRD_SLOT_W-1:0] CD_LARGEST_SLOTS = {
  CD_LARGEST_RAW_SLOTS[CD_CRD_SLOT_W-1:0],
  CD_LARGEST_ST_SLOTS[CD_CRD_SLOT_W-1:0],
  CD_LARGEST_RSP_SLOTS[CD_CRD_SLOT_W-1:0],
  CD_LARGEST_WR_SLOTS[CD_CRD_SLOT_W-1:0],
  CD_LARGEST_RD_SLOTS[CD_CRD_SLOT_W-1:0]
};
localparam integer CD_LARGEST_RD_ROWS = (CD_LARGEST_RD_SLOTS + 3) / 4;
localparam integer CD_LARGEST_WR_ROWS = (CD_LARGEST_WR_SLOTS + 3) / 4;
localparam integer CD_LARGEST_RSP_ROWS = (CD_LARGEST_RSP_SLOTS + 3) / 4;
localparam integer CD_LARGEST_ST_ROWS = (CD_LARGEST_ST_SLOTS + 3) / 4;
localparam integer CD_LARGEST_RAW_ROWS = (CD_LARGEST_RAW_SLOTS + 3) / 4;
localparam [CD_NUM_CLASSES*CD_CRD_W-1:0] CD_LARGEST_ROWS = {
  CD_LARGEST_RAW_ROWS[CD_CRD_W-1:0],
  CD_LARGEST_ST_ROWS[CD_CRD_W-1:0],
  CD_LARGEST_RSP_ROWS[CD_CRD_W-1:0],
  CD_LARGEST_WR_ROWS[CD_CRD_W-1:0],
  CD_LARGEST_RD_ROWS[CD_CRD_W-1:0]
};
localparam integer CD_RX_ROWS = 192;
localparam integer CD_RX_ROW_ADDR_W = 8;
localparam [7:0] CD_ALLOC_RD = 8'd1;
localparam [7:0] CD_ALLOC_WR = 8'd19;
localparam [7:0] CD_ALLOC_RSP = 8'd17;
localparam [7:0] CD_ALLOC_ST = 8'd19;
localparam [7:0] CD_ALLOC_RAW = 8'd5;
localparam integer CD_B_QUEUE = 64;

// Outstanding AXI transactions
localparam integer CD_RD_TAGS = 128;
localparam integer CD_WR_TAGS = 64;

// Sideband frame: opcode, sequence bit, 48-bit payload, CRC-8 (x^8 + x^2 + x + 1)
localparam integer CD_SB_FRAME_W = 64;
localparam integer CD_SB_MSG_W = 54;
localparam integer CD_SB_OP_LSB = 58;
localparam integer CD_SB_SEQ_BIT = 57;
localparam integer CD_SB_PAY_LSB = 8;
localparam integer CD_SB_PAY_W = 48;
localparam integer CD_SB_QUIET_BITS = 32;
localparam integer CD_SB_DIV = 4;

// Sideband opcodes
localparam [5:0] CD_SB_RESET = 6'h01;
localparam [5:0] CD_SB_ACK = 6'h02;
localparam [5:0] CD_SB_TRAIN_REQ = 6'h03;
localparam [5:0] CD_SB_TRAIN_ALIGN = 6'h04;
localparam [5:0] CD_SB_LANE_RESULT = 6'h05;
localparam [5:0] CD_SB_TRAIN_DONE = 6'h06;
localparam [5:0] CD_SB_LINK_DOWN = 6'h07;
localparam [5:0] CD_SB_PWR_REQ = 6'h08;
localparam [5:0] CD_SB_PWR_ACCEPT = 6'h09;
localparam [5:0] CD_SB_PWR_DENY = 6'h0A;
localparam [5:0] CD_SB_PWR_ABORT = 6'h0B;
localparam [5:0] CD_SB_WAKE = 6'h0C;
localparam [5:0] CD_SB_REG_RD = 6'h0D;
localparam [5:0] CD_SB_REG_WR = 6'h0E;
localparam [5:0] CD_SB_REG_RESP = 6'h0F;
// cd_sbd's notice to cd_trn that the partner acknowledged our TRAIN_REQ,
// never on the wire
localparam [5:0] CD_SB_REQ_TAKEN = 6'h3F;
