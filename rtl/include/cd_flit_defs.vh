// Flit, lane and PHY definitions shared by every unit

// Lanes and words
localparam integer CD_LANES = 18;
localparam integer CD_DATA_LANES = 16;
localparam integer CD_LANE_IDX_W = 5;
localparam integer CD_WORD_W = 32;
localparam integer CD_PHY_W = CD_LANES * CD_WORD_W;

// Beats, slots and flits
localparam integer CD_BEAT_W = 512;
localparam integer CD_BEAT_BYTES = 64;
localparam integer CD_SLOT_W = 128;
localparam integer CD_SLOTS_PER_BEAT = 4;
localparam integer CD_FLIT_BYTES = 256;
localparam integer CD_FLIT_BEATS = 4;
localparam integer CD_FLIT_SLOTS = 15;
localparam integer CD_SLOT_CNT_W = 3;
localparam integer CD_BEAT_IDX_W = 2;

// Header bytes
localparam integer CD_HDR_TYPE_BYTE = 0;
localparam integer CD_HDR_SEQ_BYTE = 1;
localparam integer CD_HDR_ACK_BYTE = 2;
localparam integer CD_HDR_CRD_BYTE = 3;
localparam integer CD_CRC0_BYTE = 124;
localparam integer CD_CRC1_BYTE = 252;

// Type byte fields
localparam integer CD_TYPE_KIND_LSB = 0;
localparam integer CD_TYPE_KIND_W = 2;
localparam integer CD_TYPE_RECLAIM_BIT = 2;
localparam integer CD_TYPE_STARVED_LSB = 3;

// Flit kinds; zero is reserved for idle beats
localparam [1:0] CD_KIND_IDLE = 2'd0;
localparam [1:0] CD_KIND_DATA = 2'd1;
localparam [1:0] CD_KIND_CTRL = 2'd2;
localparam [1:0] CD_KIND_NAK = 2'd3;

// Sequence and replay
localparam integer CD_SEQ_W = 8;
localparam [7:0] CD_SEQ_INIT = 8'd0;
localparam [7:0] CD_ACK_INIT = 8'd255;
localparam integer CD_REPLAY_FLITS = 32;
localparam integer CD_REPLAY_ROWS = 128;
localparam integer CD_REPLAY_ADDR_W = 7;
localparam integer CD_RESYNC_IDLE_BEATS = 4;
localparam integer CD_REPLAY_GAP_BEATS = 6;
localparam integer CD_RETRAIN_ERRORS = 8;

// Widths
localparam [1:0] CD_WIDTH_X16 = 2'd0;
localparam [1:0] CD_WIDTH_X8 = 2'd1;
localparam [1:0] CD_WIDTH_X4 = 2'd2;

// Lane scrambler, x^23 + x^18 + 1
localparam integer CD_SCR_W = 23;
localparam [22:0] CD_SCR_SEED_BASE = 23'h5A5A5A;

// Special words, sent unscrambled
localparam [31:0] CD_SYNC_WORD = 32'h3C5A_A5C3;
localparam [15:0] CD_ALIGN_TAG = 16'hA11C;
localparam [15:0] CD_MARKER_TAG = 16'hDE5C;
localparam [15:0] CD_LTEST_TAG = 16'h7E57;
localparam integer CD_DESKEW_MAX = 4;

// Lane power requests
localparam [1:0] CD_PHY_P0 = 2'd0;
localparam [1:0] CD_PHY_P1 = 2'd1;
localparam [1:0] CD_PHY_P2 = 2'd2;
localparam [1:0] CD_PHY_P3 = 2'd3;

// Lane modes from cd_trn to cd_lan, and the lane test block
localparam [2:0] CD_LMODE_QUIET = 3'd0;
localparam [2:0] CD_LMODE_ALIGN = 3'd1;
localparam [2:0] CD_LMODE_LTEST = 3'd2;
localparam [2:0] CD_LMODE_MARKER = 3'd3;
localparam [2:0] CD_LMODE_DATA = 3'd4;
localparam integer CD_LTEST_BLOCK = 128;
