// LDPC decoder pool register map

localparam LDPC_APB_ADDR_W = 14;
localparam [31:0] LDPC_ID_VALUE = 32'h4C44_0001;

// pool registers
localparam LDPC_REG_ID = 14'h0000;
localparam LDPC_REG_CTRL = 14'h0004;
localparam LDPC_REG_STATUS = 14'h0008;
localparam LDPC_REG_PROF_BUSY = 14'h000C;
localparam LDPC_REG_IRQ_STATUS = 14'h0010;
localparam LDPC_REG_IRQ_ENABLE = 14'h0014;

// statistics
localparam LDPC_REG_STAT_PKT_IN = 14'h0020;
localparam LDPC_REG_STAT_PARITY_OK = 14'h0024;
localparam LDPC_REG_STAT_PARITY_FAIL = 14'h0028;
localparam LDPC_REG_STAT_FORMAT_ERR = 14'h002C;
localparam LDPC_REG_STAT_TABLE_ERR = 14'h0030;
localparam LDPC_REG_STAT_ITER_SUM = 14'h0034;
localparam LDPC_REG_STAT_CLEAR = 14'h0038;

// profiles: PROF_BASE + 0x10 * profile
localparam LDPC_REG_PROF_BASE = 14'h0100;
localparam LDPC_REG_PROF_STRIDE = 14'h0010;
localparam LDPC_REG_PROF_CFG = 14'h0000;
localparam LDPC_REG_PROF_DEC = 14'h0004;
localparam LDPC_REG_PROF_CTRL = 14'h0008;

// code table: TABLE_BASE + 0x400 * profile + 4 * entry
localparam LDPC_REG_TABLE_BASE = 14'h2000;

// fields
localparam LDPC_CTRL_ENABLE = 0;
localparam LDPC_STATUS_IDLE = 0;
localparam LDPC_STATUS_CORE_LSB = 4;
localparam LDPC_STATUS_QUEUE_LSB = 8;
localparam LDPC_IRQ_PARITY_FAIL = 0;
localparam LDPC_IRQ_FORMAT_ERR = 1;
localparam LDPC_IRQ_TABLE_ERR = 2;
localparam LDPC_IRQ_W = 3;
localparam LDPC_CFG_Z_LSB = 0;
localparam LDPC_CFG_NB_LSB = 8;
localparam LDPC_CFG_MB_LSB = 16;
localparam LDPC_DEC_ITER_LSB = 0;
localparam LDPC_DEC_ET = 8;
localparam LDPC_DEC_OFFSET_LSB = 12;
localparam LDPC_PCTRL_ENABLE = 0;
localparam LDPC_PCTRL_BUSY = 1;
localparam LDPC_TENT_COL_LSB = 0;
localparam LDPC_TENT_SHIFT_LSB = 8;
localparam LDPC_TENT_LAST = 16;

// profile reset values
localparam [LDPC_Z_W-1:0] LDPC_RESET_Z = 7'd64;
localparam [LDPC_NB_W-1:0] LDPC_RESET_NB = 6'd32;
localparam [LDPC_MB_W-1:0] LDPC_RESET_MB = 5'd16;
localparam [LDPC_ITER_W-1:0] LDPC_RESET_ITER = 6'd10;
localparam [LDPC_OFFSET_W-1:0] LDPC_RESET_OFFSET = 2'd1;
