// Zermatt-DSP register map
//
// Byte addresses on the 16-bit APB address. Field positions are given as
// least significant bit and width. Keep in step with sw/zm_regs.h.

// identification
localparam ZM_REG_ID = 16'h0000;
localparam ZM_REG_BUILD = 16'h0004;
localparam ZM_ID_VALUE = 32'h5A4D_0100;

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

localparam ZM_STATUS_STATE = 0;
localparam ZM_STATUS_LOCKED = 4;
localparam ZM_STATUS_LOS = 5;
localparam ZM_STATUS_LOL = 6;
localparam ZM_STATUS_TR_LOCK = 7;
localparam ZM_STATUS_FOUND = 8;

localparam ZM_CAUSE_CODE = 0;
localparam ZM_CAUSE_STATE = 4;
localparam ZM_CAUSE_COUNT = 16;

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

// shadow bank, active bank at ZM_ACTIVE_OFFSET above
localparam ZM_REG_SH_FORMAT = 16'h0060;
localparam ZM_REG_SH_CD_BANK = 16'h0064;
localparam ZM_REG_SH_TAPS = 16'h0068;
localparam ZM_REG_SH_MU = 16'h006C;
localparam ZM_REG_SH_TR_GAIN = 16'h0070;
localparam ZM_REG_SH_FOE_GAIN = 16'h0074;
localparam ZM_REG_SH_NPHASE = 16'h0078;
localparam ZM_ACTIVE_OFFSET = 16'h0020;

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
localparam ZM_RST_MU = 16'h8_A_8_6;
localparam ZM_RST_TR_GAIN = 16'h0E_08;
localparam ZM_RST_FOE_GAIN = 16'h0C_06;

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
localparam ZM_RST_ING_SKEW = 32'h0000_0000;
localparam ZM_RST_ING_DC = 32'h0000_0108;
localparam ZM_RST_ING_GSOP = 32'h0000_0801;
localparam ZM_RST_ING_AGC = 32'h0200_0081;

// timing recovery
localparam ZM_REG_TR_CTRL = 16'h0140;
localparam ZM_REG_TR_STATUS = 16'h0144;
localparam ZM_REG_TR_SLIPS = 16'h0148;
localparam ZM_REG_TR_FREQ = 16'h014C;
localparam ZM_RST_TR_CTRL = 32'h0010_0801;

// equalizer and adaptation
localparam ZM_REG_ADAPT_CTRL = 16'h0160;
localparam ZM_REG_ADAPT_STATUS = 16'h0164;
localparam ZM_RST_ADAPT_CTRL = 32'h0000_0000;

// frame synchronization
localparam ZM_REG_SYNC_CTRL = 16'h0180;
localparam ZM_REG_SYNC_SEED_X = 16'h0184;
localparam ZM_REG_SYNC_SEED_Y = 16'h0188;
localparam ZM_REG_SYNC_STATUS = 16'h018C;
localparam ZM_REG_SYNC_MISSES = 16'h0190;
localparam ZM_RST_SYNC_CTRL = 32'h0003_0800;

// frequency offset
localparam ZM_REG_FOE_CTRL = 16'h01A0;
localparam ZM_REG_FOE_FREQ = 16'h01A4;
localparam ZM_RST_FOE_CTRL = 32'h0000_0001;

// phase recovery
localparam ZM_REG_CPR_CTRL = 16'h01C0;
localparam ZM_REG_CPR_STATUS = 16'h01C4;
localparam ZM_RST_CPR_CTRL = 32'h0000_0004;

// demapper
localparam ZM_REG_DEMAP_CTRL = 16'h01E0;
localparam ZM_REG_DEMAP_SIGMA_X = 16'h01E4;
localparam ZM_REG_DEMAP_SIGMA_Y = 16'h01E8;
localparam ZM_RST_DEMAP_CTRL = 32'h0000_0008;

// monitor
localparam ZM_REG_MON_LOS = 16'h0200;
localparam ZM_REG_MON_WATCHDOG = 16'h0204;
localparam ZM_REG_MON_LOL = 16'h0208;
localparam ZM_REG_MON_STATUS = 16'h020C;
localparam ZM_REG_MON_FREQ = 16'h0210;
localparam ZM_RST_MON_LOS = 32'h0040_0010;
localparam ZM_RST_MON_WATCHDOG = 32'h0000_1000;
localparam ZM_RST_MON_LOL = 32'h0000_3003;

// sequencer timeouts, in units of 256 clocks
localparam ZM_REG_SEQ_TO_BASE = 16'h0240;
localparam ZM_SEQ_TO_W = 16;
localparam ZM_RST_SEQ_TO = 16'h2000;

// unit memory windows
localparam ZM_WIN_CD_BASE = 16'h1000;
localparam ZM_WIN_CD_SIZE = 16'h1000;
localparam ZM_WIN_TAP_BASE = 16'h2000;
localparam ZM_WIN_TAP_SIZE = 16'h1000;
localparam ZM_WIN_CAP_BASE = 16'h4000;
localparam ZM_WIN_CAP_SIZE = 16'h4000;
