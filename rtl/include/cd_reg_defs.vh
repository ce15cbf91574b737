// APB register map, byte addresses on a 12-bit PADDR

localparam integer CD_APB_ADDR_W = 12;

localparam [11:0] CD_ID = 12'h000;
localparam [11:0] CD_LINK_CFG = 12'h004;
localparam [11:0] CD_LINK_CTRL = 12'h008;
localparam [11:0] CD_LINK_STS = 12'h00C;
localparam [11:0] CD_LANE_STS = 12'h010;
localparam [11:0] CD_RX_MAP0 = 12'h014;
localparam [11:0] CD_RX_MAP1 = 12'h018;
localparam [11:0] CD_RX_MAP2 = 12'h01C;
localparam [11:0] CD_PWR_CFG = 12'h020;
localparam [11:0] CD_PWR_TMR = 12'h024;
localparam [11:0] CD_WPOL_CFG = 12'h028;
localparam [11:0] CD_CRD_ALLOC0 = 12'h02C;
localparam [11:0] CD_CRD_ALLOC1 = 12'h030;
localparam [11:0] CD_WRR = 12'h034;
localparam [11:0] CD_RTX_CFG = 12'h038;
localparam [11:0] CD_CRD_CFG = 12'h03C;
localparam [11:0] CD_ERR_STS = 12'h040;
localparam [11:0] CD_IRQ_EN = 12'h044;
localparam [11:0] CD_ERR_LOG = 12'h048;
localparam [11:0] CD_RMT_CTRL = 12'h04C;
localparam [11:0] CD_RMT_WDATA = 12'h050;
localparam [11:0] CD_RMT_RDATA = 12'h054;
localparam [11:0] CD_WPOL_THR = 12'h058;

// Counters
localparam [11:0] CD_TX_MSG0 = 12'h100;
localparam [11:0] CD_RX_MSG0 = 12'h120;
localparam [11:0] CD_TX_FLITS = 12'h140;
localparam [11:0] CD_RX_FLITS = 12'h144;
localparam [11:0] CD_CRC_ERRS = 12'h148;
localparam [11:0] CD_NAKS_TX = 12'h14C;
localparam [11:0] CD_NAKS_RX = 12'h150;
localparam [11:0] CD_REPLAYS = 12'h154;
localparam [11:0] CD_RETRAINS = 12'h158;
localparam [11:0] CD_TIMEOUTS = 12'h15C;
localparam [11:0] CD_RES0 = 12'h160;
localparam [11:0] CD_LANE_ERR0 = 12'h180;
localparam [11:0] CD_WAKE_LAST = 12'h200;
localparam [11:0] CD_WAKE_MAX = 12'h204;
localparam [11:0] CD_WAKES = 12'h208;
localparam [11:0] CD_FEC_CORR = 12'h20C;
localparam [11:0] CD_FEC_UNCORR = 12'h210;

// Field values
localparam [31:0] CD_ID_VALUE = 32'hCD2D_0110;
localparam integer CD_CFG_WIDTH_LSB = 0;
localparam integer CD_CFG_SPARE_EN_BIT = 2;
localparam integer CD_CFG_WPOL_EN_BIT = 3;
localparam integer CD_CFG_XMON_EN_BIT = 4;
localparam integer CD_CFG_AUTO_TRAIN_BIT = 5;
localparam integer CD_CFG_FEC_EN_BIT = 6;
localparam integer CD_CFG_LT_THRESH_LSB = 8;
localparam integer CD_CFG_LT_THRESH_W = 4;
localparam integer CD_CTRL_TRAIN_BIT = 0;
localparam integer CD_CTRL_RETRAIN_BIT = 1;
localparam integer CD_CTRL_DISABLE_BIT = 2;
localparam integer CD_STS_ACTIVE_BIT = 0;
localparam integer CD_STS_LSTATE_LSB = 1;
localparam integer CD_STS_TX_WIDTH_LSB = 4;
localparam integer CD_STS_RX_WIDTH_LSB = 6;
localparam integer CD_STS_PSTATE_LSB = 8;
localparam integer CD_STS_REVERSED_BIT = 10;
localparam integer CD_STS_SB_UP_BIT = 11;
localparam integer CD_STS_FEC_BIT = 12;

// Link states reported in CD_LINK_STS
localparam [2:0] CD_LST_DOWN = 3'd0;
localparam [2:0] CD_LST_WAIT_PLL = 3'd1;
localparam [2:0] CD_LST_TRAIN = 3'd2;
localparam [2:0] CD_LST_ACTIVE = 3'd3;
localparam [2:0] CD_LST_RETRAIN = 3'd4;
localparam [2:0] CD_LST_SLEEP = 3'd5;

// Power states
localparam [1:0] CD_PST_ACTIVE = 2'd0;
localparam [1:0] CD_PST_STANDBY = 2'd1;
localparam [1:0] CD_PST_SLEEP = 2'd2;
localparam [1:0] CD_PST_OFF = 2'd3;

// Error status bits
localparam integer CD_ERR_CRC_BIT = 0;
localparam integer CD_ERR_RETRAIN_BIT = 1;
localparam integer CD_ERR_LINK_DOWN_BIT = 2;
localparam integer CD_ERR_PROTO_BIT = 3;
localparam integer CD_ERR_SB_BIT = 4;
localparam integer CD_ERR_CUT_PKT_BIT = 5;
localparam integer CD_ERR_SLVERR_BIT = 6;
localparam integer CD_ERR_LANE_BIT = 7;
localparam integer CD_ERR_W = 8;

// Reset values
localparam [31:0] CD_LINK_CFG_RST = 32'h0000_0224;
localparam [31:0] CD_PWR_CFG_RST = 32'h0010_0006;
localparam [31:0] CD_PWR_TMR_RST = 32'h4000_1000;
localparam [31:0] CD_WPOL_CFG_RST = 32'h0000_0400;
localparam [31:0] CD_WPOL_THR_RST = 32'h0010_0C1E;
localparam [31:0] CD_CRD_ALLOC0_RST = 32'h1311_1301;
localparam [31:0] CD_CRD_ALLOC1_RST = 32'h0000_6005;
localparam [31:0] CD_WRR_RST = 32'h0004_4444;
localparam [31:0] CD_RTX_CFG_RST = 32'h0808_0100;
localparam [31:0] CD_CRD_CFG_RST = 32'h0020_0200;
