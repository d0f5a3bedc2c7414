// Timing recovery sizes
//
// Included inside a module body after its parameter P is declared.

// elastic range and interpolator window
localparam ZM_TR_RANGE = 8;
localparam ZM_TR_HIST = 2 * ZM_TR_RANGE + 3;
localparam ZM_TR_WIN = 2 * P + ZM_TR_HIST;
localparam ZM_TR_SEL_W = 5;
localparam ZM_TR_MU_W = 8;
localparam ZM_TR_GROUP = 16;
localparam ZM_TR_GROUPS = (2 * P + ZM_TR_GROUP - 1) / ZM_TR_GROUP;

// offset and frequency formats
localparam ZM_TR_T_W = 22;
localparam ZM_TR_FRAC = 16;
localparam ZM_TR_F_W = 33;
localparam ZM_TR_G_W = 35;
localparam ZM_TR_RATE_SHIFT = 18;
localparam ZM_TR_STEP_MAX = 32768;
localparam ZM_TR_ONE_SIXTH = 10923;

// detector lanes and block
localparam ZM_TR_NT = (P / 2 < 16) ? P / 2 : 16;
localparam ZM_TR_BLOCK = 256 / P;
localparam ZM_TR_BLOCK_W = (ZM_TR_BLOCK > 1) ? $clog2(ZM_TR_BLOCK) : 1;
localparam ZM_TR_TERMS_LOG = $clog2(2 * ZM_TR_NT * ZM_TR_BLOCK);
localparam ZM_TR_SUM_W = 40;

// pipeline
localparam ZM_TR_LAT = 12;
localparam ZM_TR_LOOP_LAT = 22;
localparam ZM_TR_DELAY = 1 + (ZM_TR_LOOP_LAT + ZM_TR_BLOCK - 1) / ZM_TR_BLOCK;
localparam ZM_TR_RING_W = (ZM_TR_DELAY > 1) ? $clog2(ZM_TR_DELAY) : 1;

// frequency aid
localparam ZM_TR_AID_ITER = 14;
localparam ZM_TR_AID_XY_W = 26;
localparam ZM_TR_AID_LAT = 24;
localparam ZM_TR_AID_AHEAD = (ZM_TR_AID_LAT + ZM_TR_BLOCK - 1) / ZM_TR_BLOCK;
localparam ZM_TR_AID_SLOTS = ZM_TR_AID_AHEAD + 1;
localparam ZM_TR_AID_SLOT_W = $clog2(ZM_TR_AID_SLOTS);
localparam ZM_TR_AID_SYNTH = 4;
localparam ZM_TR_AID_SKIP = ZM_TR_AID_AHEAD + ZM_TR_DELAY + ZM_TR_AID_SYNTH - 1;
localparam ZM_TR_AID_LEN = 32;
localparam ZM_TR_AID_COUNT_W = 6;
localparam ZM_TR_AID_SCALE = 2500;
localparam ZM_TR_AID_THR_SHIFT = 22;
localparam ZM_TR_AID_DELTA_W = 40;
localparam ZM_TR_AID_ENTRY_W = ZM_TR_AID_DELTA_W + 3;

// word path compensation
localparam ZM_TR_WORD_LAT = 21;
localparam ZM_TR_PATH_WORDS = 32;
localparam ZM_TR_PATH_PTR_W = 5;
localparam ZM_TR_PATH_M_W = 6;
localparam ZM_TR_PHASE_W = 15;
localparam ZM_TR_WORD_PHASE = 13422;

// lock and gear
localparam ZM_TR_ACQ_MAX = (ZM_TR_DELAY > 3) ? 2 : 7;
localparam ZM_TR_LOCK_BLOCKS = 16;
localparam ZM_TR_GEAR_BLOCKS = 16;
