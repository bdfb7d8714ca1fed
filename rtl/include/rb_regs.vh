// Runner-BDM register map

// global registers
localparam RB_REG_ID = 16'h0000;
localparam RB_REG_STATUS = 16'h0004;
localparam RB_REG_UW_LO = 16'h0010;
localparam RB_REG_UW_HI = 16'h0014;
localparam RB_REG_DET_THR = 16'h0018;
localparam RB_REG_HDR_THR = 16'h001C;
localparam RB_REG_TIM_LOOP = 16'h0020;
localparam RB_REG_CAR_LOOP = 16'h0024;
localparam RB_REG_AGC = 16'h0028;
localparam RB_REG_LOCK_THR = 16'h002C;
localparam RB_REG_PUNCT23 = 16'h0030;
localparam RB_REG_PUNCT34 = 16'h0034;
localparam RB_REG_DET_FLOOR = 16'h0038;
localparam RB_REG_CRC_POLY = 16'h0040;
localparam RB_REG_CRC_CFG = 16'h0044;
localparam RB_REG_CRC_INIT = 16'h0048;
localparam RB_REG_CRC_XOROUT = 16'h004C;
localparam RB_REG_RING_BASE_LO = 16'h0060;
localparam RB_REG_RING_BASE_HI = 16'h0064;
localparam RB_REG_RING_SIZE = 16'h0068;
localparam RB_REG_RING_CTRL = 16'h006C;
localparam RB_REG_RING_PROD = 16'h0070;
localparam RB_REG_RING_CONS = 16'h0074;
localparam RB_REG_RING_FAIL = 16'h0078;
localparam RB_REG_RING_RSVD = 16'h007C;
localparam RB_REG_IRQ_STATUS = 16'h0080;
localparam RB_REG_IRQ_ENABLE = 16'h0084;
localparam RB_REG_IRQ_COAL = 16'h0088;
localparam RB_REG_LANE_ERR = 16'h0090;
localparam RB_REG_AXI_ERR = 16'h0094;
localparam RB_REG_DRAINED_LO = 16'h00A0;
localparam RB_REG_DRAINED_HI = 16'h00A4;
localparam RB_REG_ALARM_LO = 16'h00A8;
localparam RB_REG_ALARM_HI = 16'h00AC;

// per-channel and statistics windows
localparam RB_REG_CH_BASE = 16'h1000;
localparam RB_REG_CH_STRIDE = 16;
localparam RB_REG_CH_CTRL = 4'h0;
localparam RB_REG_CH_STEP = 4'h4;
localparam RB_REG_CH_ALARM = 4'h8;
localparam RB_REG_CH_STATUS = 4'hC;
localparam RB_REG_ST_BASE = 16'h2000;
localparam RB_REG_ST_STRIDE = 64;

// reset values
localparam [31:0] RB_ID_VALUE = 32'h5242_0101;
localparam [31:0] RB_UW_LO_RESET = 32'h5BB3_57E0;
localparam [31:0] RB_UW_HI_RESET = 32'h4314_F472;
localparam [31:0] RB_DET_THR_RESET = 32'h0000_3800;
localparam [31:0] RB_HDR_THR_RESET = 32'h0000_0060;
localparam [31:0] RB_TIM_LOOP_RESET = 32'h000D_1007;
localparam [31:0] RB_CAR_LOOP_RESET = 32'h0800_0801;
localparam [31:0] RB_AGC_RESET = 32'h000C_0200;
localparam [31:0] RB_LOCK_THR_RESET = 32'h0000_2000;
localparam [31:0] RB_PUNCT23_RESET = 32'h0002_0007;
localparam [31:0] RB_PUNCT34_RESET = 32'h0003_001B;
localparam [31:0] RB_DET_FLOOR_RESET = 32'h0000_0020;
localparam [31:0] RB_CRC_POLY_RESET = 32'h0086_4CFB;
localparam [31:0] RB_CRC_CFG_RESET = 32'h0000_0018;
localparam [31:0] RB_IRQ_COAL_RESET = 32'h0010_0001;
localparam [31:0] RB_CH_STEP_RESET = 32'hB60B_60B6;
localparam [31:0] RB_CH_ALARM_RESET = 32'h0010_0004;

// register fields
localparam RB_TIM_KP_LSB = 0;
localparam RB_TIM_KI_LSB = 8;
localparam RB_TIM_CLAMP_LSB = 16;
localparam RB_LOOP_SHIFT_W = 5;
localparam RB_CAR_CLAMP_LSB = 16;
localparam RB_AGC_TARGET_LSB = 0;
localparam RB_AGC_SHIFT_LSB = 16;
localparam RB_AGC_HOLD_LSB = 24;
localparam RB_AGC_HOLD_W = 8;
localparam RB_PUNCT_MASK_W = 16;
localparam RB_PUNCT_PERIOD_LSB = 16;
localparam RB_PUNCT_PERIOD_W = 4;
localparam RB_CRC_DEG_W = 6;
localparam RB_CRC_REFLECT_BIT = 8;
