// Runner-BDM shared definitions

// channels and lanes
localparam RB_NUM_CH = 64;
localparam RB_LANE_CH = 32;
localparam RB_CH_W = 6;
localparam RB_LCH_W = 5;
localparam RB_EPOCH_W = 2;
localparam RB_MIN_SPACING = 32;

// samples and symbols
localparam RB_SAMPLE_W = 12;
localparam RB_MF_W = 12;
localparam RB_SYM_W = 16;
localparam RB_POS_W = 13;
localparam RB_FRAC_W = 8;
localparam RB_SOFT_IN_W = 12;
localparam RB_FREQ_W = 16;
localparam RB_PHASE_W = 16;
localparam RB_SNR_W = 16;
localparam RB_M2_W = 32;
localparam RB_M4_W = 48;
localparam RB_M4_SHIFT = 8;
localparam RB_TIME_W = 64;
localparam RB_BSEQ_W = 16;

// burst format
localparam RB_UW_LEN = 64;
localparam RB_HDR_LEN = 32;
localparam RB_MSG_BITS = 256;
localparam RB_MAX_MSGS = 8;
localparam RB_TAIL = 6;
localparam RB_RATE_12 = 2'd0;
localparam RB_RATE_23 = 2'd1;
localparam RB_RATE_34 = 2'd2;
localparam RB_RATE_RSVD = 2'd3;

// soft values and buffers
localparam RB_SOFT_W = 4;
localparam RB_STEP_W = 8;
localparam RB_BUF_STEPS = 1024;
localparam RB_BUF_ADDR_W = 10;
localparam RB_BUF_PTR_W = 11;
localparam RB_BUF_WORD_STEPS = 4;
localparam RB_BUF_WORD_W = 32;
localparam RB_BUF_WADDR_W = 8;

// decoder
localparam RB_STATES = 64;
localparam RB_CHUNK = 256;
localparam RB_OVERLAP = 64;
localparam RB_TAG_W = 4;
localparam RB_MSG_IDX_W = 3;
localparam RB_BERR_W = 16;

// statistics events
localparam RB_ST_INC_W = 16;
localparam RB_ST_ID_W = 4;
localparam RB_ST_DETECTED = 4'd0;
localparam RB_ST_NO_HEADER = 4'd1;
localparam RB_ST_RESERVED = 4'd2;
localparam RB_ST_MESSAGES = 4'd3;
localparam RB_ST_CRC_FAIL = 4'd4;
localparam RB_ST_BIT_ERRORS = 4'd5;
localparam RB_ST_DROPPED = 4'd6;
localparam RB_ST_ABORTED = 4'd7;
localparam RB_ST_OVERFLOW = 4'd8;
localparam RB_ST_LOCK_LOSS = 4'd9;
localparam RB_ST_COUNTERS = 10;

// interrupt causes
localparam RB_IRQ_W = 7;
localparam RB_IRQ_RECORDS = 0;
localparam RB_IRQ_LANE = 1;
localparam RB_IRQ_HEADER = 2;
localparam RB_IRQ_OVERFLOW = 3;
localparam RB_IRQ_DROP = 4;
localparam RB_IRQ_AXI = 5;
localparam RB_IRQ_ALARM = 6;

// AXI4 manager
localparam RB_AXI_ADDR_W = 40;
localparam RB_AXI_DATA_W = 128;
localparam RB_AXI_ID_W = 4;
localparam RB_RING_IDX_W = 16;
localparam RB_MAX_OUTSTANDING = 4;
