// Ingress sizes
//
// Included inside a module body after its parameter P is declared.

// lanes per replicated coefficient copy
localparam ZM_IG_GROUP = 16;

// statistics lanes and block length
localparam ZM_IG_NST = (2 * P < 16) ? 2 * P : 16;
localparam ZM_IG_HALF = 8192 / ZM_IG_NST;
localparam ZM_IG_HALF_W = $clog2(ZM_IG_HALF);
localparam ZM_IG_LOG_N = $clog2(ZM_IG_HALF * ZM_IG_NST);

// coefficient formats
localparam ZM_IG_V_W = 13;
localparam ZM_IG_COEF_W = 16;
localparam ZM_IG_A_ONE = 16384;
localparam ZM_IG_A_MIN = 4096;
localparam ZM_IG_G_ONE = 1024;
localparam ZM_IG_STAT_W = 40;
localparam ZM_IG_LAT = 7;

// Gram-Schmidt estimates
localparam ZM_IG_MEAN_FRAC = 4;
localparam ZM_IG_GEAR = 4;
