// Zermatt-DSP shared parameters
//
// Included inside a module body after its parameters P (and NTAPS, NPHASES
// where the module has them) are declared.

// sample and coefficient widths
localparam ZM_ADC_W = 8;
localparam ZM_SW = 12;
localparam ZM_CD_W = 12;
localparam ZM_TAP_W = 16;
localparam ZM_LLR_W = 6;
localparam ZM_SYNTH_W = 17;

// fixed-point units
localparam ZM_SYM_ONE = 1024;
localparam ZM_CD_ONE = 1024;
localparam ZM_TAP_ONE = 16384;
localparam ZM_LLR_MAX = 31;

// shared module latencies and table sizes
localparam ZM_CMUL_LAT = 3;
localparam ZM_PHASE_W = 10;
localparam ZM_SC_W = 12;
localparam ZM_SC_ONE = 2047;
localparam ZM_SINCOS_LAT = 2;

// superframe
localparam ZM_SF_LEN = 16384;
localparam ZM_TRN_LEN = 64;
localparam ZM_BLK_LEN = 64;
localparam ZM_BLOCKS = 255;
localparam ZM_SF_W = 16;
localparam ZM_BEAT_W = 12;
localparam ZM_LFSR_W = 23;
localparam ZM_LFSR_TAP = 18;
localparam ZM_SEED_X = 23'h5D2C47;
localparam ZM_SEED_Y = 23'h1B6E93;

// per-build sizes
localparam ZM_NS = 2 * P;
localparam ZM_LANE_W = (P > 1) ? $clog2(P) : 1;
localparam ZM_BEATS_SF = ZM_SF_LEN / P;
localparam ZM_SAMP_BUS = ZM_NS * ZM_SW;
localparam ZM_SYM_BUS = P * ZM_SW;
localparam ZM_ADC_BUS = ZM_NS * ZM_ADC_W;
localparam ZM_LLR_BUS = 2 * P * 4 * ZM_LLR_W;
localparam ZM_NADAPT = (P < 16) ? P : 16;

// sample-domain sideband
localparam ZM_SB_TOK = 0;
localparam ZM_SB_SLIP = 1;
localparam ZM_SB_LANE = 2;
localparam ZM_SB_LANE_W = 6;
localparam ZM_SB_W = 8;

// symbol-domain tags
localparam ZM_TAG_TOK = 0;
localparam ZM_TAG_SLIP = 1;
localparam ZM_TAG_MARK = 2;
localparam ZM_TAG_TRN = 3;
localparam ZM_TAG_PLT = 4;
localparam ZM_TAG_SOF = 5;
localparam ZM_TAG_MOVED = 6;
localparam ZM_TAG_SF = 8;
localparam ZM_TAG_BEAT = ZM_TAG_SF + ZM_SF_W;
localparam ZM_TAG_REFX = ZM_TAG_BEAT + ZM_BEAT_W;
localparam ZM_TAG_REFY = ZM_TAG_REFX + 2 * P;
localparam ZM_TAG_W = ZM_TAG_REFY + 2 * P;

// acquisition sequencer states
localparam ZM_SEQ_W = 4;
localparam ZM_SEQ_IDLE = 4'd0;
localparam ZM_SEQ_WAIT = 4'd1;
localparam ZM_SEQ_CMA = 4'd2;
localparam ZM_SEQ_FRAME = 4'd3;
localparam ZM_SEQ_FOE = 4'd4;
localparam ZM_SEQ_CPR = 4'd5;
localparam ZM_SEQ_RDE = 4'd6;
localparam ZM_SEQ_DD = 4'd7;
localparam ZM_SEQ_LOCKED = 4'd8;

// restart causes
localparam ZM_CAUSE_W = 4;
localparam ZM_CAUSE_NONE = 4'd0;
localparam ZM_CAUSE_LOS = 4'd1;
localparam ZM_CAUSE_WATCHDOG = 4'd2;
localparam ZM_CAUSE_SLIP = 4'd3;
localparam ZM_CAUSE_FRAME = 4'd4;
localparam ZM_CAUSE_EVM = 4'd5;
localparam ZM_CAUSE_SINGULAR = 4'd6;
localparam ZM_CAUSE_TIMEOUT = 4'd7;
localparam ZM_CAUSE_HOST = 4'd8;

// unit memory windows
localparam ZM_WIN_AW = 12;
