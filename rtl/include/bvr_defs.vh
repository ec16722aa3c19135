// =============================================================================
// bvr_defs.vh : time base, widths, states and fault codes
// =============================================================================
// Included inside a module body. Every name is a localparam.

// -----------------------------------------------------------------------------
// Time base
// -----------------------------------------------------------------------------
localparam integer BVR_PHASES         = 6;
localparam integer BVR_PERIOD_CYCLES  = 320;
localparam integer BVR_CNT_W          = 9;
localparam integer BVR_FINE_W         = 5;
localparam integer BVR_TICKS_PER_CYC  = 32;
localparam integer BVR_PERIOD_TICKS   = 10240;
localparam integer BVR_TICK_W         = 14;
localparam integer BVR_DUTY_W         = 14;
localparam integer BVR_SLOT_TICKS_B   = 1280;

// -----------------------------------------------------------------------------
// Dead time
// -----------------------------------------------------------------------------
localparam integer BVR_DT_W           = 8;
localparam integer BVR_DT_MAX         = 205;
localparam integer BVR_DT_HARD_FLOOR  = 10;
localparam integer BVR_EDGES          = 12;
localparam integer BVR_BANDS          = 4;

// -----------------------------------------------------------------------------
// Sample widths
// -----------------------------------------------------------------------------
localparam integer BVR_ERR_W          = 8;
localparam integer BVR_ERRS_W         = 16;
localparam integer BVR_ERRS_FRAC      = 4;
localparam integer BVR_IPH_W          = 10;
localparam integer BVR_IRAIL_W        = 13;
localparam integer BVR_VIN_W          = 12;
localparam integer BVR_IIN_W          = 12;
localparam integer BVR_VSET_W         = 10;
localparam integer BVR_TRIM_W         = 10;
localparam integer BVR_NACT_W         = 3;
localparam integer BVR_CNT16_W        = 16;

// -----------------------------------------------------------------------------
// Power estimator
// -----------------------------------------------------------------------------
localparam integer BVR_PE_TRUNC_W     = 24;
localparam integer BVR_PE_SUM_W       = 29;
localparam integer BVR_PE_POOL_W      = 5;
localparam integer BVR_PE_LOADC_W     = 32;
localparam integer BVR_PE_LOADC_LIM_W = 16;
localparam integer BVR_PE_LFSR_W      = 16;
localparam [15:0]  BVR_PE_LFSR_SEED   = 16'hACE1;
localparam integer BVR_PE_RESULT_LAT  = 72;

// -----------------------------------------------------------------------------
// Compensator
// -----------------------------------------------------------------------------
localparam integer BVR_COEF_W         = 16;
localparam integer BVR_COEFS          = 6;
localparam integer BVR_SHIFT_W        = 5;
localparam integer BVR_U_W            = 24;
localparam integer BVR_U_FRAC         = 8;

// -----------------------------------------------------------------------------
// Rail states
// -----------------------------------------------------------------------------
localparam [1:0] BVR_RAIL_OFF         = 2'd0;
localparam [1:0] BVR_RAIL_SOFT_START  = 2'd1;
localparam [1:0] BVR_RAIL_REGULATE    = 2'd2;
localparam [1:0] BVR_RAIL_FAULT       = 2'd3;

// -----------------------------------------------------------------------------
// Phase gate states
// -----------------------------------------------------------------------------
localparam [2:0] BVR_PH_OFF           = 3'd0;
localparam [2:0] BVR_PH_LS_ON         = 3'd1;
localparam [2:0] BVR_PH_DEAD_LH       = 3'd2;
localparam [2:0] BVR_PH_HS_ON         = 3'd3;
localparam [2:0] BVR_PH_DEAD_HL       = 3'd4;

// -----------------------------------------------------------------------------
// Rail fault causes, one bit each
// -----------------------------------------------------------------------------
localparam integer BVR_FAULTS         = 8;
localparam integer BVR_FLT_OC         = 0;
localparam integer BVR_FLT_OV         = 1;
localparam integer BVR_FLT_UV         = 2;
localparam integer BVR_FLT_STAGE      = 3;
localparam integer BVR_FLT_ERR_STALE  = 4;
localparam integer BVR_FLT_ERR_FROZEN = 5;
localparam integer BVR_FLT_SHOOT      = 6;
localparam integer BVR_FLT_RSVD       = 7;

// Protection fault pulses from bvr_protect, per rail
localparam integer BVR_PFLT_W         = 4;
localparam integer BVR_PFLT_OC        = 0;
localparam integer BVR_PFLT_OV        = 1;
localparam integer BVR_PFLT_UV        = 2;
localparam integer BVR_PFLT_STAGE     = 3;
