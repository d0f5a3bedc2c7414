// Zermatt-DSP register map
//
// Byte addresses on the 16-bit APB address. Field positions are given as
// least significant bit and width. Keep in step with sw/zm_regs.h.

// identification
localparam ZM_REG_ID = 16'h0000;
localparam ZM_REG_BUILD = 16'h0004;
localparam ZM_ID_VALUE = 32'h5A4D_0100;
localparam ZM_BUILD_P = 0;
localparam ZM_BUILD_NTAPS = 8;
localparam ZM_BUILD_NPHASES = 16;
localparam ZM_BUILD_FIELD_W = 8;

// global control and status
localparam ZM_REG_CTRL = 16'h0008;
localparam ZM_REG_STATUS = 16'h000C;
localparam ZM_REG_CAUSE = 16'h0010;
localparam ZM_REG_IRQ_STATUS = 16'h0014;
localparam ZM_REG_IRQ_ENABLE = 16'h0018;
localparam ZM_REG_FRAME = 16'h001C;

localparam ZM_CTRL_SEQ_EN = 0;
localparam ZM_CTRL_ADAPT_EN = 1;
localparam ZM_CTRL_RESTART = 2;
localparam ZM_CTRL_W = 3;
localparam ZM_RST_CTRL = 32'h0000_0001;

localparam ZM_STATUS_STATE = 0;
localparam ZM_STATUS_LOCKED = 4;
localparam ZM_STATUS_LOS = 5;
localparam ZM_STATUS_LOL = 6;
localparam ZM_STATUS_TR_LOCK = 7;
localparam ZM_STATUS_FOUND = 8;
localparam ZM_STATUS_WATCHDOG = 9;
localparam ZM_STATUS_FO_LOCK = 10;
localparam ZM_STATUS_CP_LOCK = 11;
localparam ZM_STATUS_CONVERGED = 12;
localparam ZM_STATUS_ARMED = 13;
localparam ZM_STATUS_INFLIGHT = 14;

localparam ZM_CAUSE_CODE = 0;
localparam ZM_CAUSE_STATE = 4;
localparam ZM_CAUSE_COUNT = 16;
localparam ZM_CAUSE_COUNT_W = 16;

localparam ZM_FRAME_SF = 0;
localparam ZM_FRAME_BEAT = 16;
localparam ZM_FRAME_REBASES = 28;

// interrupt bits
localparam ZM_IRQ_LOCKED = 0;
localparam ZM_IRQ_LOS = 1;
localparam ZM_IRQ_LOL = 2;
localparam ZM_IRQ_SLIP = 3;
localparam ZM_IRQ_SINGULAR = 4;
localparam ZM_IRQ_FRAME_LOSS = 5;
localparam ZM_IRQ_TIMEOUT = 6;
localparam ZM_IRQ_COMMIT_DONE = 7;
localparam ZM_IRQ_COMMIT_DEFER = 8;
localparam ZM_IRQ_COMMIT_REFUSE = 9;
localparam ZM_IRQ_CAPTURE = 10;
localparam ZM_IRQ_W = 11;
localparam ZM_RST_IRQ_ENABLE = 32'h0000_0000;

// commit engine
localparam ZM_REG_COMMIT = 16'h0040;
localparam ZM_REG_COMMIT_CANCEL = 16'h0044;
localparam ZM_REG_COMMIT_STATUS = 16'h0048;
localparam ZM_REG_COMMIT_LEAD = 16'h004C;

localparam ZM_COMMIT_ARMED = 0;
localparam ZM_COMMIT_INFLIGHT = 1;
localparam ZM_COMMIT_DONE = 2;
localparam ZM_COMMIT_DEFERRED = 3;
localparam ZM_COMMIT_REFUSED = 4;
localparam ZM_COMMIT_UNLOCKED = 5;
localparam ZM_COMMIT_OFFBOUND = 6;
localparam ZM_COMMIT_CANCELLED = 7;
localparam ZM_COMMIT_SF = 16;
localparam ZM_COMMIT_FLAGS_W = 8;
localparam ZM_COMMIT_TARGET = 0;
localparam ZM_COMMIT_CANCEL_REQ = 0;
localparam ZM_COMMIT_LEAD_BEATS = 0;
localparam ZM_FLIGHT_W = 9;

// shadow bank, active bank at ZM_ACTIVE_OFFSET above
localparam ZM_REG_SH_FORMAT = 16'h0060;
localparam ZM_REG_SH_CD_BANK = 16'h0064;
localparam ZM_REG_SH_TAPS = 16'h0068;
localparam ZM_REG_SH_MU = 16'h006C;
localparam ZM_REG_SH_TR_GAIN = 16'h0070;
localparam ZM_REG_SH_FOE_GAIN = 16'h0074;
localparam ZM_REG_SH_NPHASE = 16'h0078;
localparam ZM_ACTIVE_OFFSET = 16'h0020;
localparam ZM_REG_ACT_FORMAT = 16'h0080;
localparam ZM_REG_ACT_CD_BANK = 16'h0084;
localparam ZM_REG_ACT_TAPS = 16'h0088;
localparam ZM_REG_ACT_MU = 16'h008C;
localparam ZM_REG_ACT_TR_GAIN = 16'h0090;
localparam ZM_REG_ACT_FOE_GAIN = 16'h0094;
localparam ZM_REG_ACT_NPHASE = 16'h0098;

localparam ZM_FMT_QPSK = 1'b0;
localparam ZM_FMT_16QAM = 1'b1;

// committed field widths and reset values
localparam ZM_FMT_W = 1;
localparam ZM_BANK_W = 1;
localparam ZM_TAPS_W = 5;
localparam ZM_MU_W = 16;
localparam ZM_GAIN_W = 16;
localparam ZM_NPH_W = 7;
localparam ZM_RST_FORMAT = 1'b0;
localparam ZM_RST_CD_BANK = 1'b0;
localparam ZM_RST_MU = 16'h6_6_8_6;
localparam ZM_RST_TR_GAIN = 16'h0E_08;
localparam ZM_RST_FOE_GAIN = 16'h0C_06;

// committed field limits, active taps and test phases up to the build maximum
localparam ZM_TAPS_MIN = 7;
localparam ZM_NPH_MIN = 16;
localparam ZM_MU_SHIFT_W = 4;
localparam ZM_MU_SHIFT_MIN = 1;
localparam ZM_GAIN_SHIFT_MIN = 1;

// step sizes: right shifts of 4 bits each
localparam ZM_MU_CMA = 0;
localparam ZM_MU_RDE = 4;
localparam ZM_MU_DD = 8;
localparam ZM_MU_TRK = 12;

// loop gains: proportional and integral right shifts
localparam ZM_GAIN_KP = 0;
localparam ZM_GAIN_KI = 8;
localparam ZM_GAIN_SHIFT_W = 5;

// ingress
localparam ZM_REG_ING_SKEW = 16'h0100;
localparam ZM_REG_ING_DC = 16'h0104;
localparam ZM_REG_ING_GSOP = 16'h0108;
localparam ZM_REG_ING_AGC = 16'h010C;
localparam ZM_REG_ING_POWER_X = 16'h0110;
localparam ZM_REG_ING_POWER_Y = 16'h0114;
localparam ZM_REG_ING_CLIP = 16'h0118;

localparam ZM_SKEW_W = 5;
localparam ZM_SKEW_MAX = 16;
localparam ZM_SKEW_XI = 0;
localparam ZM_SKEW_XQ = 8;
localparam ZM_SKEW_YI = 16;
localparam ZM_SKEW_YQ = 24;
localparam ZM_RST_ING_SKEW = 32'h0000_0000;
localparam ZM_RST_ING_DC = 32'h0000_0102;
localparam ZM_RST_ING_GSOP = 32'h0000_2801;
localparam ZM_RST_ING_AGC = 32'h0200_0081;

// timing recovery
localparam ZM_REG_TR_CTRL = 16'h0140;
localparam ZM_REG_TR_STATUS = 16'h0144;
localparam ZM_REG_TR_SLIPS = 16'h0148;
localparam ZM_REG_TR_FREQ = 16'h014C;
localparam ZM_RST_TR_CTRL = 32'h2010_3633;
// The P = 64 build resets ACQ to 1, because its loop delay is 7 blocks and a
// wider acquisition gear makes the loop ring.
localparam ZM_RST_TR_CTRL_P64 = 32'h2010_3613;
localparam ZM_REG_TR_PATH = 16'h0150;
// Each build resets TR_PATH to its own top-level word path: two blocks in the
// synthesizer and 8 log2(4P) + 12 clocks through zm_ingress and zm_cdeq.
localparam ZM_RST_TR_PATH = 32'h0000_0074;
localparam ZM_RST_TR_PATH_P4 = 32'h0000_00AC;
localparam ZM_RST_TR_PATH_P16 = 32'h0000_005C;
localparam ZM_RST_TR_PATH_P64 = 32'h0000_0054;

// equalizer and adaptation
localparam ZM_REG_ADAPT_CTRL = 16'h0160;
localparam ZM_REG_ADAPT_STATUS = 16'h0164;
localparam ZM_REG_ADAPT_THR = 16'h0168;
localparam ZM_REG_ADAPT_ERR = 16'h016C;
localparam ZM_REG_ADAPT_CENTROID = 16'h0170;
localparam ZM_RST_ADAPT_CTRL = 32'h100F_0020;
localparam ZM_RST_ADAPT_THR = 32'h019A_0400;
localparam ZM_ADAPT_SING_THR = 0;
localparam ZM_ADAPT_SING_THR_W = 8;
localparam ZM_ADAPT_BLOCK = 8;
localparam ZM_ADAPT_BLOCK_W = 3;
localparam ZM_ADAPT_LEAK = 12;
localparam ZM_ADAPT_LEAK_W = 4;
localparam ZM_ADAPT_FIR_EN = 16;
localparam ZM_ADAPT_TRK_EN = 17;
localparam ZM_ADAPT_ROT_EN = 18;
localparam ZM_ADAPT_CENTER_EN = 19;
localparam ZM_ADAPT_CONV_BLOCKS = 24;
localparam ZM_ADAPT_CONV_BLOCKS_W = 8;
localparam ZM_ADAPT_THR_CMA = 0;
localparam ZM_ADAPT_THR_DD = 16;
localparam ZM_ADAPT_THR_W = 16;
localparam ZM_AD_ERR_POWER = 0;
localparam ZM_AD_ERR_COUNT = 16;
localparam ZM_AD_ERR_MODE = 24;
localparam ZM_AD_ERR_CSHIFT = 28;
localparam ZM_AD_CENTROID_MOMENT = 0;
localparam ZM_AD_CENTROID_ENERGY = 16;
localparam ZM_AD_STATUS_OWNER = 0;
localparam ZM_AD_STATUS_SINGULAR = 1;
localparam ZM_AD_STATUS_BUSY = 2;
localparam ZM_AD_STATUS_YSHIFT = 4;
localparam ZM_AD_STATUS_YSHIFT_W = 4;
localparam ZM_AD_STATUS_DET = 16;

// tap window word indices
localparam ZM_TAPWIN_FILTER = 32;
localparam ZM_TAPWIN_TRK = 256;
localparam ZM_TAPWIN_ROT = 260;
localparam ZM_TAPWIN_PUSH = 264;
localparam ZM_PUSH_TAPS = 0;
localparam ZM_PUSH_TRK = 1;
localparam ZM_PUSH_ROT = 2;

// frame synchronization
localparam ZM_REG_SYNC_CTRL = 16'h0180;
localparam ZM_REG_SYNC_SEED_X = 16'h0184;
localparam ZM_REG_SYNC_SEED_Y = 16'h0188;
localparam ZM_REG_SYNC_STATUS = 16'h018C;
localparam ZM_REG_SYNC_MISSES = 16'h0190;
localparam ZM_RST_SYNC_CTRL = 32'h3003_0C00;

localparam ZM_SYNC_CTRL_THRESH = 0;
localparam ZM_SYNC_CTRL_YALIGN = 16;
localparam ZM_SYNC_CTRL_SWAP = 17;
localparam ZM_SYNC_CTRL_AGREE = 24;
localparam ZM_SYNC_TH_W = 12;
localparam ZM_SYNC_AGREE_W = 7;

localparam ZM_SYNC_ST_FOUND = 0;
localparam ZM_SYNC_ST_SEARCH = 1;
localparam ZM_SYNC_ST_SWAPPED = 2;
localparam ZM_SYNC_ST_QUAD_OK = 3;
localparam ZM_SYNC_ST_QUAD_X = 4;
localparam ZM_SYNC_ST_QUAD_Y = 6;
localparam ZM_SYNC_ST_STATE = 8;
localparam ZM_SYNC_ST_SHIFT = 16;
localparam ZM_SYNC_ST_YSHIFT = 24;
localparam ZM_RST_SYNC_SEED_X = 32'h005D_2C47;
localparam ZM_RST_SYNC_SEED_Y = 32'h001B_6E93;

// frequency offset
localparam ZM_REG_FOE_CTRL = 16'h01A0;
localparam ZM_REG_FOE_FREQ = 16'h01A4;
localparam ZM_RST_FOE_CTRL = 32'h0020_4001;

localparam ZM_FOE_CTRL_TRN_EN = 0;
localparam ZM_FOE_CTRL_HOLD = 1;
localparam ZM_FOE_CTRL_LOCK_ERR = 8;
localparam ZM_FOE_CTRL_LOCK_PILOTS = 16;

// phase recovery
localparam ZM_REG_CPR_CTRL = 16'h01C0;
localparam ZM_REG_CPR_STATUS = 16'h01C4;
localparam ZM_RST_CPR_CTRL = 32'h1800_0208;
localparam ZM_CPR_HALF = 0;
localparam ZM_CPR_HALF_W = 4;
localparam ZM_CPR_LOCK_REFS = 8;
localparam ZM_CPR_LOCK_REFS_W = 4;
localparam ZM_CPR_NO_CORR = 16;
localparam ZM_CPR_LOCK_SCORE = 24;
localparam ZM_CPR_LOCK_SCORE_W = 6;
localparam ZM_CPR_SCORE_STEP = 8;
localparam ZM_CPR_ST_LOCK = 0;
localparam ZM_CPR_ST_RESOLVED = 1;
localparam ZM_CPR_ST_OFF_X = 2;
localparam ZM_CPR_ST_OFF_Y = 4;
localparam ZM_CPR_ST_SLIPS = 8;
localparam ZM_CPR_ST_UNCORR = 16;

// demapper
localparam ZM_REG_DEMAP_CTRL = 16'h01E0;
localparam ZM_REG_DEMAP_SIGMA_X = 16'h01E4;
localparam ZM_REG_DEMAP_SIGMA_Y = 16'h01E8;
localparam ZM_RST_DEMAP_CTRL = 32'h0000_0608;
localparam ZM_DEMAP_GAIN = 0;
localparam ZM_DEMAP_GAIN_W = 5;
localparam ZM_DEMAP_SIGMA_SHIFT = 8;
localparam ZM_DEMAP_SIGMA_SHIFT_W = 4;

// monitor
localparam ZM_REG_MON_LOS = 16'h0200;
localparam ZM_REG_MON_WATCHDOG = 16'h0204;
localparam ZM_REG_MON_LOL = 16'h0208;
localparam ZM_REG_MON_STATUS = 16'h020C;
localparam ZM_REG_MON_FREQ = 16'h0210;
localparam ZM_RST_MON_LOS = 32'h0040_0020;
localparam ZM_RST_MON_WATCHDOG = 32'h0000_1000;
localparam ZM_RST_MON_LOL = 32'h0006_3003;
localparam ZM_MON_PWR_MIN = 0;
localparam ZM_MON_CLIP_MAX = 16;
localparam ZM_MON_WD_CLOCKS_W = 24;
localparam ZM_MON_MISS_MAX = 0;
localparam ZM_MON_MISS_MAX_W = 4;
localparam ZM_MON_EVM_MAX = 8;
localparam ZM_MON_EVM_MAX_W = 8;
localparam ZM_MON_EVM_SHIFT = 16;
localparam ZM_MON_EVM_SHIFT_W = 4;
localparam ZM_MON_ST_LOS = 0;
localparam ZM_MON_ST_LOS_LOW = 1;
localparam ZM_MON_ST_LOS_CLIP = 2;
localparam ZM_MON_ST_WATCHDOG = 3;
localparam ZM_MON_ST_LOL = 4;
localparam ZM_MON_ST_LOL_MISS = 5;
localparam ZM_MON_ST_LOL_EVM = 6;
localparam ZM_MON_ST_LOL_SLIP = 7;
localparam ZM_MON_ST_MISSES = 8;
localparam ZM_MON_ST_LOS_DEAD = 12;
localparam ZM_MON_ST_LOL_HOLD = 13;
localparam ZM_MON_ST_EVM_VALID = 14;
localparam ZM_MON_ST_UNCORR = 16;
localparam ZM_MON_ST_CAPTURE = 24;

// monitor measurements and capture
localparam ZM_REG_MON_MEAS = 16'h0214;
localparam ZM_REG_MON_SNR_X = 16'h0218;
localparam ZM_REG_MON_SNR_Y = 16'h021C;
localparam ZM_REG_MON_EVM = 16'h0220;
localparam ZM_REG_MON_MSE_X = 16'h0224;
localparam ZM_REG_MON_MSE_Y = 16'h0228;
localparam ZM_REG_MON_MEAS_STATUS = 16'h022C;
localparam ZM_REG_MON_BER_X = 16'h0230;
localparam ZM_REG_MON_BER_Y = 16'h0234;
localparam ZM_REG_MON_BER_BITS = 16'h0238;
localparam ZM_REG_MON_FREQ_COARSE = 16'h023C;
localparam ZM_REG_MON_FREQ_FINE = 16'h0260;
localparam ZM_REG_MON_CAP_CTRL = 16'h0264;
localparam ZM_REG_MON_CAP_CMD = 16'h0268;
localparam ZM_REG_MON_CAP_STATUS = 16'h026C;
localparam ZM_REG_MON_CAP_FRAME = 16'h0270;
localparam ZM_RST_MON_MEAS = 32'h0000_0402;
localparam ZM_RST_MON_CAP_CTRL = 32'h0000_0000;
localparam ZM_MON_SNR_SHIFT = 0;
localparam ZM_MON_BER_SHIFT = 8;
localparam ZM_MON_MEAS_SHIFT_W = 4;
localparam ZM_MON_SNR_W = 24;
localparam ZM_MON_EVM_W = 16;
localparam ZM_MON_EVM_X = 0;
localparam ZM_MON_EVM_Y = 16;
localparam ZM_MON_MSE_W = 25;
localparam ZM_MON_MS_BLOCKS = 0;
localparam ZM_MON_MS_SNR_DROPS = 8;
localparam ZM_MON_MS_WINDOWS = 16;
localparam ZM_MON_MS_BER_DROPS = 24;
localparam ZM_MON_MS_COUNT_W = 8;
localparam ZM_MON_BER_W = 24;
localparam ZM_MON_CAP_SOURCE = 0;
localparam ZM_MON_CAP_EN_LOL = 4;
localparam ZM_MON_CAP_EN_SLIP = 5;
localparam ZM_MON_CAP_EN_LOS = 6;
localparam ZM_MON_CAP_EN_COMMIT = 7;
localparam ZM_MON_CAP_PRE = 16;
localparam ZM_MON_CAP_PRE_W = 9;
localparam ZM_MON_CMD_ARM = 0;
localparam ZM_MON_CMD_TRIGGER = 1;
localparam ZM_MON_CMD_ABORT = 2;
localparam ZM_MON_CMD_W = 3;
localparam ZM_MON_CS_STATE = 0;
localparam ZM_MON_CS_STATE_W = 2;
localparam ZM_MON_CS_SOURCE = 2;
localparam ZM_MON_CS_MISSED = 3;
localparam ZM_MON_CS_CAUSE = 4;
localparam ZM_MON_CS_CAUSE_W = 3;
localparam ZM_MON_CS_PRE = 16;
localparam ZM_MON_CAP_IDLE = 0;
localparam ZM_MON_CAP_ARMED = 1;
localparam ZM_MON_CAP_POST = 2;
localparam ZM_MON_CAP_DONE = 3;
localparam ZM_MON_TRIG_HOST = 1;
localparam ZM_MON_TRIG_LOL = 2;
localparam ZM_MON_TRIG_SLIP = 3;
localparam ZM_MON_TRIG_LOS = 4;
localparam ZM_MON_TRIG_COMMIT = 5;
localparam ZM_MON_CF_SF = 0;
localparam ZM_MON_CF_BEAT = 16;

// word index of each read-only register on mo_regs
localparam ZM_MON_RO_SNR_X = 0;
localparam ZM_MON_RO_SNR_Y = 1;
localparam ZM_MON_RO_EVM = 2;
localparam ZM_MON_RO_MSE_X = 3;
localparam ZM_MON_RO_MSE_Y = 4;
localparam ZM_MON_RO_MEAS_STATUS = 5;
localparam ZM_MON_RO_BER_X = 6;
localparam ZM_MON_RO_BER_Y = 7;
localparam ZM_MON_RO_BER_BITS = 8;
localparam ZM_MON_RO_FREQ_COARSE = 9;
localparam ZM_MON_RO_FREQ_FINE = 10;
localparam ZM_MON_RO_CAP_STATUS = 11;
localparam ZM_MON_RO_CAP_FRAME = 12;
localparam ZM_MON_RO_N = 13;

// sequencer timeouts, in units of 256 clocks
localparam ZM_REG_SEQ_TO_BASE = 16'h0240;
localparam ZM_SEQ_TO_W = 16;
localparam ZM_RST_SEQ_TO = 16'h2000;
localparam ZM_REG_SEQ_TO_WAIT = 16'h0240;
localparam ZM_REG_SEQ_TO_CMA = 16'h0244;
localparam ZM_REG_SEQ_TO_FRAME = 16'h0248;
localparam ZM_REG_SEQ_TO_FOE = 16'h024C;
localparam ZM_REG_SEQ_TO_CPR = 16'h0250;
localparam ZM_REG_SEQ_TO_RDE = 16'h0254;
localparam ZM_REG_SEQ_TO_DD = 16'h0258;
localparam ZM_SEQ_TO_COUNT = 7;
localparam ZM_SEQ_TO_UNIT_W = 8;
localparam ZM_SEQ_SETTLE = 16;

// unit memory windows
localparam ZM_WIN_CD_BASE = 16'h1000;
localparam ZM_WIN_CD_SIZE = 16'h1000;
localparam ZM_WIN_CD_BANK1 = 16'h1800;
localparam ZM_CD_BANK_BIT = 9;
localparam ZM_CD_RE = 0;
localparam ZM_CD_IM = 16;
localparam ZM_WIN_TAP_BASE = 16'h2000;
localparam ZM_WIN_TAP_SIZE = 16'h1000;
localparam ZM_WIN_CAP_BASE = 16'h4000;
localparam ZM_WIN_CAP_SIZE = 16'h4000;

// ingress fields
localparam ZM_ING_SKEW_XI = 0;
localparam ZM_ING_SKEW_XQ = 8;
localparam ZM_ING_SKEW_YI = 16;
localparam ZM_ING_SKEW_YQ = 24;
localparam ZM_ING_DC_SHIFT = 0;
localparam ZM_ING_DC_SHIFT_W = 4;
localparam ZM_ING_DC_EN = 8;
localparam ZM_ING_GSOP_EN = 0;
localparam ZM_ING_GSOP_MIN = 8;
localparam ZM_ING_GSOP_SHIFT = 12;
localparam ZM_ING_GSOP_SHIFT_W = 4;
localparam ZM_ING_AGC_EN = 0;
localparam ZM_ING_AGC_MIN = 4;
localparam ZM_ING_AGC_TARGET = 16;
localparam ZM_ING_MIN_W = 4;
localparam ZM_ING_TARGET_W = 11;

// timing recovery fields
localparam ZM_TR_CTRL_EN = 0;
localparam ZM_TR_CTRL_ACQ = 4;
localparam ZM_TR_CTRL_RC = 8;
localparam ZM_TR_CTRL_LOCK_THR = 16;
localparam ZM_TR_CTRL_AID = 1;
localparam ZM_TR_CTRL_AID_ROUNDS = 12;
localparam ZM_TR_CTRL_AID_THR = 24;
localparam ZM_TR_PATH_CLOCKS = 0;
localparam ZM_TR_PATH_CLOCKS_W = 10;
localparam ZM_TR_ST_SLIP = 18;
localparam ZM_TR_ST_AID = 19;
localparam ZM_TR_ST_AID_ROUNDS = 24;
