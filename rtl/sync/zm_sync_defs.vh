// Frame synchronization constants

// correlator widths
localparam ZM_SYNC_Q_W = 8;
localparam ZM_SYNC_Q_SHIFT = 4;
localparam ZM_SYNC_D_SHIFT = 6;
localparam ZM_SYNC_PROD_W = 2 * ZM_SYNC_Q_W;
localparam ZM_SYNC_D_W = 11;
localparam ZM_SYNC_DMAG_W = 10;
localparam ZM_SYNC_C_W = 17;
localparam ZM_SYNC_TERMS = 63;
localparam ZM_SYNC_A_MIN = 256;

// differential codes {axis, real axis, real sign, imaginary sign}
localparam ZM_SYNC_CODE_W = 4;
localparam ZM_SYNC_CODE_AXIS = 3;
localparam ZM_SYNC_CODE_REAL = 2;
localparam ZM_SYNC_CODE_SR = 1;
localparam ZM_SYNC_CODE_SI = 0;
localparam ZM_SYNC_LEAF_W = 3;
localparam ZM_SYNC_QSUM_W = 9;
localparam ZM_SYNC_MAG_W = 9;

// 63 agreeing codes of magnitude 3
localparam ZM_SYNC_QNORM = 189;
localparam ZM_SYNC_LIMIT_W = 21;

// output and reference pairs
localparam ZM_SYNC_PAIRS = 4;
localparam ZM_SYNC_XX = 0;
localparam ZM_SYNC_YY = 1;
localparam ZM_SYNC_XY = 2;
localparam ZM_SYNC_YX = 3;

// stream positions modulo one superframe
localparam ZM_SYNC_POS_W = 14;

// search states
localparam ZM_SYNC_STATE_W = 4;
localparam ZM_SYNC_IDLE = 4'd0;
localparam ZM_SYNC_SEARCH = 4'd1;
localparam ZM_SYNC_HOLD = 4'd2;
localparam ZM_SYNC_SETTLE = 4'd3;
localparam ZM_SYNC_ALIGN = 4'd4;
localparam ZM_SYNC_SWAP = 4'd5;
localparam ZM_SYNC_FOUND = 4'd6;
localparam ZM_SYNC_DECIDE = 4'd7;
localparam ZM_SYNC_ORDER = 4'd8;

// search timing in valid beats
localparam ZM_SYNC_SETTLE_BEATS = 64;
localparam ZM_SYNC_MARK_BEATS = 256;
localparam ZM_SYNC_WAIT_W = 9;
localparam ZM_SYNC_YSHIFT_W = 3;
localparam ZM_SYNC_YSHIFT_MAX = 2;

// LFSR bits of one superframe, 64 training symbols then 255 pilots
localparam ZM_SYNC_TRN_BITS = 128;
localparam ZM_SYNC_REF_BITS = ZM_SYNC_TRN_BITS + 510;
