// Surin-PTR control register map (byte offsets on the AXI4-Lite port)

localparam SUR_AXI_ADDR_W = 16;
localparam SUR_AXI_DATA_W = 32;

localparam [15:0] SUR_REG_ID = 16'h0000;
localparam [15:0] SUR_REG_VERSION = 16'h0004;
localparam [15:0] SUR_REG_CTRL = 16'h0008;
localparam [15:0] SUR_REG_STATUS = 16'h000C;
localparam [15:0] SUR_REG_SESSION_KILL = 16'h0010;
localparam [15:0] SUR_REG_IRQ_STATUS = 16'h0014;
localparam [15:0] SUR_REG_IRQ_ENABLE = 16'h0018;
localparam [15:0] SUR_REG_STALE_NS_LO = 16'h0020;
localparam [15:0] SUR_REG_STALE_NS_HI = 16'h0024;
localparam [15:0] SUR_REG_REPEAT_NS_LO = 16'h0028;
localparam [15:0] SUR_REG_REPEAT_NS_HI = 16'h002C;
localparam [15:0] SUR_REG_THR_INTERVAL = 16'h0030;
localparam [15:0] SUR_REG_THR_SESS = 16'h0034;
localparam [15:0] SUR_REG_THR_ACCT = 16'h0038;
localparam [15:0] SUR_REG_ERR_INFO = 16'h0040;
localparam [15:0] SUR_REG_ERR_ADDR = 16'h0044;
localparam [15:0] SUR_REG_ECC_SINGLES = 16'h0048;
localparam [15:0] SUR_REG_ECC_DOUBLES = 16'h004C;
localparam [15:0] SUR_REG_NOTICE_DROPS = 16'h0050;
localparam [15:0] SUR_REG_SCRUB_PASSES = 16'h0054;
localparam [15:0] SUR_REG_STAMP = 16'h0060;
localparam [15:0] SUR_REG_SEQ_EXPECT = 16'h0080;
localparam [15:0] SUR_REG_TBL_CMD = 16'h0100;
localparam [15:0] SUR_REG_TBL_ADDR = 16'h0104;
localparam [15:0] SUR_REG_TBL_STATUS = 16'h0108;
localparam [15:0] SUR_REG_TBL_DATA = 16'h0140;
localparam [15:0] SUR_REG_REASON_COUNT = 16'h0400;

localparam SUR_TBL_DATA_WORDS = 16;
localparam SUR_REASON_COUNTERS = 256;

localparam [31:0] SUR_ID_VALUE = 32'h5350_5452;
localparam [31:0] SUR_VERSION_VALUE = 32'h0001_0100;

// CTRL bits
localparam SUR_CTRL_GLOBAL_KILL = 0;
localparam SUR_CTRL_SCRUB_EN = 1;

// STATUS bits
localparam SUR_STATUS_INIT_DONE = 0;
localparam SUR_STATUS_TBL_BUSY = 1;

// IRQ_STATUS and IRQ_ENABLE bits
localparam SUR_IRQ_ECC_DOUBLE = 0;
localparam SUR_IRQ_ALARM = 1;
localparam SUR_IRQ_ECC_SINGLE = 2;
localparam SUR_IRQ_NOTICE_DROP = 3;

// TBL_CMD fields: writing TBL_CMD starts the operation
localparam SUR_TBL_CMD_TABLE = 0;
localparam SUR_TBL_CMD_WRITE = 8;

// TBL_STATUS bits
localparam SUR_TBL_ST_BUSY = 0;
localparam SUR_TBL_ST_DOUBLE = 1;
localparam SUR_TBL_ST_SINGLE = 2;
localparam SUR_TBL_ST_NOT_FOUND = 3;
localparam SUR_TBL_ST_BAD_CMD = 4;
