// Unpacker slot kinds, row geometry and queue sizes

// Slot kinds: classes 0 to 4, then B, LM and nothing
localparam [2:0] UPK_KIND_B = 3'd5;
localparam [2:0] UPK_KIND_LM = 3'd6;
localparam [2:0] UPK_KIND_NONE = 3'd7;

// Rows and staging
localparam integer UPK_FILL_W = 2;
localparam integer UPK_ROW_CNT_W = 8;
localparam [4:0] UPK_RAW_BEATS = 5'd4;

// Full rows waiting for the write port; four is the worst case for
// back-to-back flits with every class holding three staged slots
localparam integer UPK_WQ_DEPTH = 4;
localparam integer UPK_WQ_PTR_W = 2;

// Reader slot buffer
localparam integer UPK_RDR_SLOTS = 8;
localparam integer UPK_RDR_OCC_W = 4;

// B queue, four banks of sixteen slots
localparam integer UPK_BQ_BANKS = 4;
localparam integer UPK_BQ_BANK_DEPTH = 16;
localparam integer UPK_BQ_BANK_ADDR_W = 4;
localparam integer UPK_BQ_PTR_W = 6;
localparam integer UPK_BQ_SLOT_W = 82;
localparam integer UPK_BQ_CNT_W = 7;
