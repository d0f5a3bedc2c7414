// Frequency offset constants

// phase, frequency and angle widths
localparam ZM_FOE_PH_W = 24;
localparam ZM_FOE_ANG_W = 16;
localparam ZM_FOE_ANG_TO_PH = ZM_FOE_PH_W - ZM_FOE_ANG_W;
localparam ZM_FOE_IDX_SHIFT = ZM_FOE_PH_W - 10;
localparam ZM_FOE_KI_EXTRA = 6;

// arctangent
localparam ZM_FOE_AT_IN_W = 18;
localparam ZM_FOE_AT_W = 21;
localparam ZM_FOE_AT_ITER = 14;
localparam ZM_FOE_AT_LAT = 8;

// training differentials
localparam ZM_FOE_Q_W = 8;
localparam ZM_FOE_Q_SHIFT = 4;
localparam ZM_FOE_PROD_W = 16;
localparam ZM_FOE_D_SHIFT = 6;
localparam ZM_FOE_D_W = 11;
localparam ZM_FOE_SUM_W = 18;
localparam ZM_FOE_LAG = 32;

// Coherence a training needs for its update, in 1/4096 of the magnitude sum.
// It is the reset frame threshold of zm_sync, so a training that the
// correlator would not take gives no update.
localparam ZM_FOE_THRESH_W = 12;
localparam [ZM_FOE_THRESH_W-1:0] ZM_FOE_TRN_THRESH = 3072;

// loop updates in flight, indexed by input beat number
localparam ZM_FOE_SLOTS = 32;
localparam ZM_FOE_SLOT_W = 5;

// lock count
localparam ZM_FOE_LOCK_W = 8;
localparam [ZM_FOE_LOCK_W-1:0] ZM_FOE_LOCK_DROP = 8;
