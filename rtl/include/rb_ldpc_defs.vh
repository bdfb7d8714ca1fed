// LDPC decoder pool shared definitions

// pool
localparam LDPC_CORES = 2;
localparam LDPC_CORE_W = 2;
localparam LDPC_QUEUE_DEPTH = 8;

// code limits
localparam LDPC_ZMIN = 8;
localparam LDPC_ZMAX = 64;
localparam LDPC_Z_W = 7;
localparam LDPC_SHIFT_W = 6;
localparam LDPC_NB_MAX = 32;
localparam LDPC_NB_W = 6;
localparam LDPC_COL_W = 5;
localparam LDPC_MB_MIN = 2;
localparam LDPC_MB_MAX = 16;
localparam LDPC_MB_W = 5;
localparam LDPC_LAYER_W = 4;
localparam LDPC_ENTRIES = 256;
localparam LDPC_ENTRY_W = 8;
localparam LDPC_PROFILES = 8;
localparam LDPC_PROF_W = 3;
localparam LDPC_ITER_MAX = 32;
localparam LDPC_ITER_W = 6;
localparam LDPC_OFFSET_W = 2;
localparam LDPC_N_MAX = 2048;
localparam LDPC_K_MAX = 1920;
localparam LDPC_K_W = 11;
localparam LDPC_FLIP_W = 12;

// soft values
localparam LDPC_LLR_W = 8;
localparam LDPC_POST_MAX = 127;
localparam LDPC_DIFF_W = 9;
localparam LDPC_MAG_W = 5;
localparam LDPC_MAG_MAX = 31;
localparam LDPC_COLUMN_W = LDPC_ZMAX * LDPC_LLR_W;

// streams
localparam LDPC_BEAT_W = 128;
localparam LDPC_BEAT_LLRS = 16;
localparam LDPC_IN_BEATS_MAX = 128;
localparam LDPC_IN_BEAT_W = 8;
localparam LDPC_OUT_BEATS_MAX = 15;
localparam LDPC_OUT_BEAT_W = 4;

// header beat
localparam LDPC_HDR_TAG_LSB = 0;
localparam LDPC_HDR_PROF_LSB = 32;

// status beat
localparam LDPC_ST_TAG_LSB = 0;
localparam LDPC_ST_PROF_LSB = 32;
localparam LDPC_ST_CORE_LSB = 36;
localparam LDPC_ST_ERR_LSB = 40;
localparam LDPC_ST_PARITY = 44;
localparam LDPC_ST_ITER_LSB = 48;
localparam LDPC_ST_FLIP_LSB = 64;
localparam LDPC_ST_K_LSB = 80;

// error codes
localparam LDPC_ERR_W = 3;
localparam [LDPC_ERR_W-1:0] LDPC_ERR_NONE = 3'd0;
localparam [LDPC_ERR_W-1:0] LDPC_ERR_SHORT = 3'd1;
localparam [LDPC_ERR_W-1:0] LDPC_ERR_LONG = 3'd2;
localparam [LDPC_ERR_W-1:0] LDPC_ERR_DISABLED = 3'd3;
localparam [LDPC_ERR_W-1:0] LDPC_ERR_TABLE = 3'd4;

// table entry as stored
localparam LDPC_TE_COL_LSB = 0;
localparam LDPC_TE_SHIFT_LSB = 5;
localparam LDPC_TE_LAST = 11;
localparam LDPC_TE_W = 12;
localparam LDPC_TADDR_W = LDPC_PROF_W + LDPC_ENTRY_W;

// decoding parameters latched with a packet
localparam LDPC_PAR_Z_LSB = 0;
localparam LDPC_PAR_NB_LSB = 7;
localparam LDPC_PAR_MB_LSB = 13;
localparam LDPC_PAR_ITER_LSB = 18;
localparam LDPC_PAR_ET = 24;
localparam LDPC_PAR_OFFSET_LSB = 25;
localparam LDPC_PAR_PROF_LSB = 27;
localparam LDPC_PAR_W = 30;

// core result
localparam LDPC_RES_FLIP_LSB = 0;
localparam LDPC_RES_ITER_LSB = 12;
localparam LDPC_RES_PARITY = 18;
localparam LDPC_RES_TABLE_ERR = 19;
localparam LDPC_RES_W = 20;

// order queue entry
localparam LDPC_OQ_TAG_LSB = 0;
localparam LDPC_OQ_PROF_LSB = 32;
localparam LDPC_OQ_CORE_LSB = 35;
localparam LDPC_OQ_ERR_LSB = 37;
localparam LDPC_OQ_K_LSB = 40;
localparam LDPC_OQ_W = 51;
