// =============================================================================
// bvr_regmap.vh : APB register addresses and reset values
// =============================================================================
// Included inside a module body. Byte addresses, 32-bit registers.

localparam integer BVR_APB_AW         = 12;
localparam integer BVR_APB_DW         = 32;

// -----------------------------------------------------------------------------
// Global
// -----------------------------------------------------------------------------
localparam [11:0] BVR_REG_ID          = 12'h000;
localparam [11:0] BVR_REG_BUILD       = 12'h004;
localparam [11:0] BVR_REG_CTRL        = 12'h008;
localparam [11:0] BVR_REG_STATUS      = 12'h00C;
localparam [11:0] BVR_REG_IRQ_STATUS  = 12'h010;
localparam [11:0] BVR_REG_IRQ_ENABLE  = 12'h014;
localparam [11:0] BVR_REG_FAULT0      = 12'h018;
localparam [11:0] BVR_REG_FAULT1      = 12'h01C;
localparam [11:0] BVR_REG_COMMIT      = 12'h020;
localparam [11:0] BVR_REG_CNT_CLEAR   = 12'h024;
localparam [11:0] BVR_REG_PWM_CFG     = 12'h028;
localparam [11:0] BVR_REG_COMP_CLAMP  = 12'h02C;
localparam [11:0] BVR_REG_PROT_OC     = 12'h030;
localparam [11:0] BVR_REG_PROT_VOLT   = 12'h034;
localparam [11:0] BVR_REG_SHARE       = 12'h038;
localparam [11:0] BVR_REG_DT_CFG      = 12'h03C;

// -----------------------------------------------------------------------------
// Front end
// -----------------------------------------------------------------------------
localparam [11:0] BVR_REG_FE_ERR_CFG    = 12'h044;
localparam [11:0] BVR_REG_FE_ERR_FROZEN = 12'h048;

// -----------------------------------------------------------------------------
// Optimizer and estimator
// -----------------------------------------------------------------------------
localparam [11:0] BVR_REG_OPT_CTRL      = 12'h080;
localparam [11:0] BVR_REG_OPT_SETTLE    = 12'h084;
localparam [11:0] BVR_REG_PE_CFG        = 12'h088;
localparam [11:0] BVR_REG_PE_VAR_INIT   = 12'h08C;
localparam [11:0] BVR_REG_PE_LIMITS     = 12'h090;
localparam [11:0] BVR_REG_LEARN_SEL     = 12'h094;
localparam [11:0] BVR_REG_LEARN         = 12'h098;
localparam [11:0] BVR_REG_OPT_STATUS    = 12'h09C;
localparam [11:0] BVR_REG_OPT_DECISIONS = 12'h0A0;
localparam [11:0] BVR_REG_PE_DP         = 12'h0A4;
localparam [11:0] BVR_REG_PE_Z          = 12'h0A8;
localparam [11:0] BVR_REG_PE_VAR_LO     = 12'h0AC;
localparam [11:0] BVR_REG_PE_VAR_HI     = 12'h0B0;
localparam [11:0] BVR_REG_PE_STATUS     = 12'h0B4;
localparam [11:0] BVR_REG_PHASE_STATE   = 12'h0B8;
localparam [11:0] BVR_REG_OPT_POOL      = 12'h0BC;
localparam [11:0] BVR_REG_PE_CONTRAST   = 12'h0C0;
localparam [11:0] BVR_REG_PE_SUM        = 12'h0C4;
localparam [11:0] BVR_REG_PE_LOADC      = 12'h0C8;
localparam [11:0] BVR_REG_PE_PAIR       = 12'h0CC;
localparam [11:0] BVR_REG_PE_OFFS0      = 12'h0D0;
localparam [11:0] BVR_REG_PE_OFFS1      = 12'h0D4;
localparam [11:0] BVR_REG_PE_PAIRC      = 12'h0D8;
localparam [11:0] BVR_REG_PE_PAIRO      = 12'h0DC;
localparam [11:0] BVR_REG_PE_VARD_LO    = 12'h0E0;
localparam [11:0] BVR_REG_PE_VARD_HI    = 12'h0E4;
localparam [11:0] BVR_REG_PE_D          = 12'h0E8;

// -----------------------------------------------------------------------------
// Per rail, base plus rail times stride
// -----------------------------------------------------------------------------
localparam [11:0] BVR_REG_RAIL_BASE   = 12'h100;
localparam [11:0] BVR_REG_RAIL_STRIDE = 12'h040;
localparam [11:0] BVR_RREG_VSET       = 12'h000;
localparam [11:0] BVR_RREG_SHED       = 12'h004;
localparam [11:0] BVR_RREG_SHED_THR   = 12'h008;
localparam [11:0] BVR_RREG_ERR_BAND   = 12'h00C;
localparam [11:0] BVR_RREG_COEF01     = 12'h010;
localparam [11:0] BVR_RREG_COEF23     = 12'h014;
localparam [11:0] BVR_RREG_COEF45     = 12'h018;
localparam [11:0] BVR_RREG_COEF_SHIFT = 12'h01C;
localparam [11:0] BVR_RREG_BAND_THR01 = 12'h020;
localparam [11:0] BVR_RREG_BAND_THR2H = 12'h024;
localparam [11:0] BVR_RREG_DUTY       = 12'h028;
localparam [11:0] BVR_RREG_IRAIL      = 12'h02C;

// -----------------------------------------------------------------------------
// Front-end channels, per channel c at base plus 4c
// -----------------------------------------------------------------------------
localparam [11:0] BVR_REG_FE_RANGE    = 12'h180;
localparam [11:0] BVR_REG_FE_CHAN     = 12'h1C0;

// -----------------------------------------------------------------------------
// Dead times, per phase p at base plus 4p; table per rail r and band b
// -----------------------------------------------------------------------------
localparam [11:0] BVR_REG_DT_LIVE     = 12'h200;
localparam [11:0] BVR_REG_DT_CMD      = 12'h220;
localparam [11:0] BVR_REG_FLOOR       = 12'h240;
localparam [11:0] BVR_REG_DT_TABLE    = 12'h260;

// -----------------------------------------------------------------------------
// Counters, read only
// -----------------------------------------------------------------------------
localparam [11:0] BVR_REG_REJ_CNT     = 12'h300;
localparam [11:0] BVR_REG_OC_CNT      = 12'h330;
localparam [11:0] BVR_REG_SHOOT_CNT   = 12'h334;

// -----------------------------------------------------------------------------
// Global configuration words, in register-block storage order
// -----------------------------------------------------------------------------
localparam integer BVR_GLOBALS             = 17;
localparam integer BVR_GLOBAL_CTRL         = 0;
localparam integer BVR_GLOBAL_PWM_CFG      = 1;
localparam integer BVR_GLOBAL_COMP_CLAMP   = 2;
localparam integer BVR_GLOBAL_PROT_OC      = 3;
localparam integer BVR_GLOBAL_PROT_VOLT    = 4;
localparam integer BVR_GLOBAL_SHARE        = 5;
localparam integer BVR_GLOBAL_DT_CFG       = 6;
localparam integer BVR_GLOBAL_ERR_CFG      = 7;
localparam integer BVR_GLOBAL_ERR_FROZEN   = 8;
localparam integer BVR_GLOBAL_OPT_CTRL     = 9;
localparam integer BVR_GLOBAL_OPT_SETTLE   = 10;
localparam integer BVR_GLOBAL_PE_CFG       = 11;
localparam integer BVR_GLOBAL_PE_VAR_INIT  = 12;
localparam integer BVR_GLOBAL_PE_LIMITS    = 13;
localparam integer BVR_GLOBAL_OPT_POOL     = 14;
localparam integer BVR_GLOBAL_PE_CONTRAST  = 15;
localparam integer BVR_GLOBAL_PE_PAIR      = 16;
localparam integer BVR_RAIL_WORDS          = 14;

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------
localparam [31:0] BVR_ID_VALUE         = 32'h4256_5243;
localparam [7:0]  BVR_RST_MIN_PULSE    = 8'd32;
localparam [7:0]  BVR_RST_ERR_ADV      = 8'd48;
localparam [7:0]  BVR_RST_IPH_LEAD     = 8'd24;
localparam [13:0] BVR_RST_UMIN         = 14'd64;
localparam [13:0] BVR_RST_UMAX         = 14'd8192;
localparam [9:0]  BVR_RST_OC_LIMIT     = 10'd400;
localparam [3:0]  BVR_RST_OC_PERSIST   = 4'd8;
localparam [7:0]  BVR_RST_OV_THR       = 8'd50;
localparam [7:0]  BVR_RST_UV_THR       = 8'hCE;
localparam [7:0]  BVR_RST_UV_COUNT     = 8'd8;
localparam [3:0]  BVR_RST_SHARE_SHIFT  = 4'd6;
localparam [3:0]  BVR_RST_SHARE_PSHIFT = 4'd1;
localparam [9:0]  BVR_RST_TRIM_LIMIT   = 10'd256;
localparam [7:0]  BVR_RST_BACKOFF      = 8'd8;

localparam [7:0]  BVR_RST_ERR_MIN     = 8'h80;
localparam [7:0]  BVR_RST_ERR_MAX     = 8'h7F;
localparam [15:0] BVR_RST_ERR_FROZEN  = 16'd256;
localparam [9:0]  BVR_RST_IPH_MIN     = 10'h200;
localparam [9:0]  BVR_RST_IPH_MAX     = 10'h1FF;
localparam [11:0] BVR_RST_VI_MIN      = 12'd0;
localparam [11:0] BVR_RST_VI_MAX      = 12'd4095;
localparam [7:0]  BVR_RST_STALE       = 8'd64;
localparam [2:0]  BVR_RST_SOFT_SHIFT  = 3'd3;
localparam [7:0]  BVR_RST_STUCK_IPH   = 8'd64;
localparam [7:0]  BVR_RST_STUCK_IIN   = 8'd64;

localparam [9:0]  BVR_RST_VSET        = 10'd800;
localparam [7:0]  BVR_RST_SLEW        = 8'd1;
localparam [7:0]  BVR_RST_DWELL       = 8'd64;
localparam [9:0]  BVR_RST_ADD_THR     = 10'd150;
localparam [9:0]  BVR_RST_SHED_THR    = 10'd100;
localparam [7:0]  BVR_RST_ERR_BAND    = 8'd10;
localparam [12:0] BVR_RST_BAND_THR1   = 13'd150;
localparam [12:0] BVR_RST_BAND_THR2   = 13'd350;
localparam [12:0] BVR_RST_BAND_THR3   = 13'd600;
localparam [12:0] BVR_RST_BAND_HYST   = 13'd20;
localparam [7:0]  BVR_RST_DT          = 8'd205;
localparam [7:0]  BVR_RST_FLOOR       = 8'd0;

localparam [0:0]  BVR_RST_OPT_EN        = 1'b0;
localparam [7:0]  BVR_RST_OPT_CONV      = 8'd4;
localparam [7:0]  BVR_RST_OPT_STEP      = 8'd16;
localparam [7:0]  BVR_RST_OPT_STEP_MAX  = 8'd64;
localparam [15:0] BVR_RST_OPT_SETTLE    = 16'd256;
localparam [4:0]  BVR_RST_PE_WIN        = 5'd7;
localparam [7:0]  BVR_RST_PE_SETTLE     = 8'd8;
localparam [3:0]  BVR_RST_PE_VAR_SHIFT  = 4'd4;
localparam [7:0]  BVR_RST_PE_K          = 8'h30;
localparam [31:0] BVR_RST_PE_VAR_INIT   = 32'h0100_0000;
localparam [15:0] BVR_RST_PE_REJ_LIMIT  = 16'd8;
localparam [9:0]  BVR_RST_PE_LOAD_DELTA = 10'd20;
localparam [3:0]  BVR_RST_OPT_PAIRS     = 4'd2;
localparam [3:0]  BVR_RST_OPT_PAIRS_MAX = 4'd8;
localparam [7:0]  BVR_RST_OPT_TRIM_MAX  = 8'd16;
localparam [3:0]  BVR_RST_OPT_RERUNS    = 4'd4;
localparam [15:0] BVR_RST_PE_LOADC_LIM  = 16'd4000;
localparam [4:0]  BVR_RST_LEARN_SEL     = 5'd0;
localparam [15:0] BVR_RST_PE_PAIR_LIMIT = 16'd2500;
localparam [3:0]  BVR_RST_PE_OFFS_SHIFT = 4'd3;

// -----------------------------------------------------------------------------
// Reset values of fields without their own constant above
// -----------------------------------------------------------------------------
localparam [1:0]  BVR_RST_RAIL_EN     = 2'b11;
localparam [0:0]  BVR_RST_ERR_MEDIAN  = 1'b0;
localparam [0:0]  BVR_RST_IPH_MEDIAN  = 1'b1;
localparam [0:0]  BVR_RST_VIN_MEDIAN  = 1'b1;
localparam [0:0]  BVR_RST_IIN_MEDIAN  = 1'b1;
localparam [7:0]  BVR_RST_STUCK_ERR   = 8'd0;
localparam [7:0]  BVR_RST_STUCK_VIN   = 8'd0;
localparam [2:0]  BVR_RST_FORCE_N     = 3'd0;
localparam [0:0]  BVR_RST_AUTO_SHED   = 1'b0;

// -----------------------------------------------------------------------------
// Strides and block constants
// -----------------------------------------------------------------------------
localparam [11:0] BVR_REG_WORD        = 12'h004;
localparam integer BVR_REJ_CHANNELS   = 10;
localparam integer BVR_FE_CHANNELS    = 10;
localparam integer BVR_FE_CH_IPH      = 2;
localparam integer BVR_FE_CH_VIN      = 8;
localparam integer BVR_FE_CH_IIN      = 9;
localparam integer BVR_FE_CODE_W      = 12;
localparam integer BVR_FAULT_CAUSES   = 7;
localparam integer BVR_IRQ_W          = 6;
localparam integer BVR_ERR_CHANNELS   = 2;

// Field widths not given by the unit widths
localparam integer BVR_BYTE_FIELD_W    = 8;
localparam integer BVR_NIBBLE_FIELD_W  = 4;
localparam integer BVR_SHED_THR_W      = 10;
localparam integer BVR_WORD_W          = 32;
localparam integer BVR_OPT_SETTLE_W    = 16;
localparam integer BVR_PE_WIN_W        = 5;
localparam integer BVR_PE_REJ_LIMIT_W  = 16;
localparam integer BVR_PE_LOAD_DELTA_W = 10;
localparam integer BVR_LEARN_SEL_W     = 5;
localparam integer BVR_LEARN_W         = 18;
localparam integer BVR_OPT_GROUP_W     = 5;
localparam integer BVR_PE_CONTRAST_W   = 24;
localparam integer BVR_PE_VAR_W        = 46;
localparam integer BVR_VERDICT_W       = 2;
localparam integer BVR_PHASE_STATE_W   = 18;
localparam integer BVR_PE_OFFS_W       = 16;
localparam integer BVR_PE_D_W          = 24;

// -----------------------------------------------------------------------------
// Field positions, least significant bit
// -----------------------------------------------------------------------------
localparam integer BVR_BUILD_PHASES_LSB      = 0;
localparam integer BVR_BUILD_RAILS_LSB       = 4;
localparam integer BVR_BUILD_RAIL_A_LSB      = 8;
localparam integer BVR_BUILD_RAIL_B_LSB      = 12;
localparam integer BVR_CTRL_RAIL_EN_LSB      = 0;

// STATUS holds rail r state at 2r and its active count at 4 + 4r
localparam integer BVR_STATUS_STATE_LSB      = 0;
localparam integer BVR_STATUS_STATE_STEP     = 2;
localparam integer BVR_STATUS_N_LSB          = 4;
localparam integer BVR_STATUS_N_STEP         = 4;
localparam integer BVR_STATUS_UPDATE_PENDING = 16;
localparam integer BVR_STATUS_COMMIT_LSB     = 17;

localparam integer BVR_IRQ_FAULT0            = 0;
localparam integer BVR_IRQ_FAULT1            = 1;
localparam integer BVR_IRQ_SHOOT             = 2;
localparam integer BVR_IRQ_OC_CUT            = 3;
localparam integer BVR_IRQ_REJECT            = 4;
localparam integer BVR_IRQ_STALLED           = 5;

localparam integer BVR_PWM_MIN_PULSE_LSB     = 0;
localparam integer BVR_PWM_ERR_ADV_LSB       = 8;
localparam integer BVR_PWM_IPH_LEAD_LSB      = 16;
localparam integer BVR_CLAMP_UMIN_LSB        = 0;
localparam integer BVR_CLAMP_UMAX_LSB        = 16;
localparam integer BVR_OC_LIMIT_LSB          = 0;
localparam integer BVR_OC_PERSIST_LSB        = 16;
localparam integer BVR_VOLT_OV_THR_LSB       = 0;
localparam integer BVR_VOLT_UV_THR_LSB       = 8;
localparam integer BVR_VOLT_UV_COUNT_LSB     = 16;
localparam integer BVR_SHARE_SHIFT_LSB       = 0;
localparam integer BVR_SHARE_PSHIFT_LSB      = 4;
localparam integer BVR_SHARE_TRIM_LIMIT_LSB  = 16;
localparam integer BVR_BACKOFF_LSB           = 0;

// Front-end channel words
localparam integer BVR_FE_MIN_LSB            = 0;
localparam integer BVR_FE_MAX_LSB            = 16;
localparam integer BVR_FE_MEDIAN_LSB         = 0;
localparam integer BVR_FE_STUCK_LSB          = 8;
localparam integer BVR_FE_STALE_LSB          = 16;
localparam integer BVR_FE_SOFT_SHIFT_LSB     = 24;
localparam integer BVR_FE_SOFT_SHIFT_W       = 3;
localparam integer BVR_FE_FROZEN_LSB         = 0;

localparam integer BVR_VSET_TARGET_LSB       = 0;
localparam integer BVR_VSET_SLEW_LSB         = 16;
localparam integer BVR_SHED_FORCE_N_LSB      = 0;
localparam integer BVR_SHED_AUTO_LSB         = 8;
localparam integer BVR_SHED_DWELL_LSB        = 16;
localparam integer BVR_SHED_ADD_THR_LSB      = 0;
localparam integer BVR_SHED_SHED_THR_LSB     = 16;
localparam integer BVR_ERR_BAND_LSB          = 0;
localparam integer BVR_COEF_LO_LSB           = 0;
localparam integer BVR_COEF_HI_LSB           = 16;
localparam integer BVR_COEF_SHIFT_LSB        = 0;
localparam integer BVR_BAND_THR1_LSB         = 0;
localparam integer BVR_BAND_THR2_LSB         = 16;
localparam integer BVR_BAND_THR3_LSB         = 0;
localparam integer BVR_BAND_HYST_LSB         = 16;
localparam integer BVR_DUTY_CMD_LSB          = 0;
localparam integer BVR_DUTY_BAND_LSB         = 16;
localparam integer BVR_IRAIL_LSB             = 0;

// DT_LIVE, DT_CMD, FLOOR and DT_TABLE share the low two bytes
localparam integer BVR_DT_LH_LSB             = 0;
localparam integer BVR_DT_HL_LSB             = 8;
localparam integer BVR_DT_FLOOR_LH_LSB       = 16;
localparam integer BVR_DT_FLOOR_HL_LSB       = 24;
localparam integer BVR_COUNT_LSB             = 0;

// Optimizer and estimator configuration
localparam integer BVR_OPT_EN_LSB            = 0;
localparam integer BVR_OPT_CONV_LSB          = 8;
localparam integer BVR_OPT_STEP_LSB          = 16;
localparam integer BVR_OPT_STEP_MAX_LSB      = 24;
localparam integer BVR_OPT_SETTLE_LSB        = 0;
localparam integer BVR_PE_WIN_LSB            = 0;
localparam integer BVR_PE_SETTLE_LSB         = 8;
localparam integer BVR_PE_VAR_SHIFT_LSB      = 16;
localparam integer BVR_PE_K_LSB              = 24;
localparam integer BVR_PE_VAR_INIT_LSB       = 0;
localparam integer BVR_PE_REJ_LIMIT_LSB      = 0;
localparam integer BVR_PE_LOAD_DELTA_LSB     = 16;
localparam integer BVR_OPT_PAIRS_LSB         = 0;
localparam integer BVR_OPT_PAIRS_MAX_LSB     = 4;
localparam integer BVR_OPT_TRIM_MAX_LSB      = 8;
localparam integer BVR_OPT_RERUNS_LSB        = 16;
localparam integer BVR_PE_PAIR_LIMIT_LSB     = 0;
localparam integer BVR_PE_OFFS_SHIFT_LSB     = 16;
localparam integer BVR_PE_LOADC_LIM_LSB      = 0;
localparam integer BVR_LEARN_SEL_PHASE_LSB   = 0;
localparam integer BVR_LEARN_SEL_BAND_LSB    = 3;

// Optimizer and estimator status
localparam integer BVR_LEARN_LH_LSB          = 0;
localparam integer BVR_LEARN_HL_LSB          = 8;
localparam integer BVR_LEARN_LH_VALID        = 16;
localparam integer BVR_LEARN_HL_VALID        = 17;
localparam integer BVR_OPT_CONVERGED_LSB     = 0;
localparam integer BVR_OPT_TRIM_SETTLED_LSB  = 2;
localparam integer BVR_OPT_STALLED_LSB       = 4;
localparam integer BVR_OPT_GROUP_LSB         = 8;
localparam integer BVR_OPT_CUR_STEP_LSB      = 16;
localparam integer BVR_OPT_DECISIONS_LSB     = 0;
localparam integer BVR_OPT_DROPS_LSB         = 16;
localparam integer BVR_PE_CONTRAST_LSB       = 0;
localparam integer BVR_PE_VAR_HI_LSB         = 32;
localparam integer BVR_PE_VERDICT_LSB        = 0;
localparam integer BVR_PE_GROUP_FLAG         = 2;
localparam integer BVR_PE_BUSY               = 3;
localparam integer BVR_PE_WIN_FLAG           = 4;
localparam integer BVR_PE_ORDER              = 5;
localparam integer BVR_PE_LEAD               = 6;
localparam integer BVR_PE_PAIR               = 7;
localparam integer BVR_PE_POOL_N_LSB         = 8;
localparam integer BVR_PE_GROUPS_LSB         = 16;
localparam integer BVR_PE_PAIR_FLAG          = 21;
localparam integer BVR_PE_OFFS_HL_LSB        = 16;
localparam integer BVR_PHASE_STATE_LSB       = 0;

// -----------------------------------------------------------------------------
// Writable bits
// -----------------------------------------------------------------------------
localparam [31:0] BVR_MASK_CTRL         = 32'h0000_0003;
localparam [31:0] BVR_MASK_IRQ          = 32'h0000_003F;
localparam [31:0] BVR_MASK_FAULT        = 32'h0000_007F;
localparam [31:0] BVR_MASK_COMMIT       = 32'h0000_0003;
localparam [31:0] BVR_MASK_CNT_CLEAR    = 32'h0000_0001;
localparam [31:0] BVR_MASK_PWM_CFG      = 32'h00FF_FFFF;
localparam [31:0] BVR_MASK_COMP_CLAMP   = 32'h3FFF_3FFF;
localparam [31:0] BVR_MASK_PROT_OC      = 32'h000F_03FF;
localparam [31:0] BVR_MASK_PROT_VOLT    = 32'h00FF_FFFF;
localparam [31:0] BVR_MASK_SHARE        = 32'h03FF_00FF;
localparam [31:0] BVR_MASK_DT_CFG       = 32'h0000_00FF;
localparam [31:0] BVR_MASK_FE_ERR_RANGE = 32'h00FF_00FF;
localparam [31:0] BVR_MASK_FE_IPH_RANGE = 32'h03FF_03FF;
localparam [31:0] BVR_MASK_FE_VI_RANGE  = 32'h0FFF_0FFF;
localparam [31:0] BVR_MASK_FE_CHAN      = 32'h00FF_FF01;
localparam [31:0] BVR_MASK_FE_ERR_CFG   = 32'h0700_0000;
localparam [31:0] BVR_MASK_FE_FROZEN    = 32'h0000_FFFF;
localparam [31:0] BVR_MASK_VSET         = 32'h00FF_03FF;
localparam [31:0] BVR_MASK_SHED         = 32'h00FF_0107;
localparam [31:0] BVR_MASK_SHED_THR     = 32'h03FF_03FF;
localparam [31:0] BVR_MASK_ERR_BAND     = 32'h0000_00FF;
localparam [31:0] BVR_MASK_COEF         = 32'hFFFF_FFFF;
localparam [31:0] BVR_MASK_COEF_SHIFT   = 32'h0000_001F;
localparam [31:0] BVR_MASK_BAND_THR     = 32'h1FFF_1FFF;
localparam [31:0] BVR_MASK_DT_PAIR      = 32'h0000_FFFF;
localparam [31:0] BVR_MASK_OPT_CTRL     = 32'hFFFF_FF01;
localparam [31:0] BVR_MASK_OPT_SETTLE   = 32'h0000_FFFF;
localparam [31:0] BVR_MASK_PE_CFG       = 32'hFF0F_FF1F;
localparam [31:0] BVR_MASK_PE_VAR_INIT  = 32'hFFFF_FFFF;
localparam [31:0] BVR_MASK_PE_LIMITS    = 32'h03FF_FFFF;
localparam [31:0] BVR_MASK_LEARN_SEL    = 32'h0000_001F;
localparam [31:0] BVR_MASK_OPT_POOL     = 32'h000F_FFFF;
localparam [31:0] BVR_MASK_PE_CONTRAST  = 32'h0000_FFFF;
localparam [31:0] BVR_MASK_PE_PAIR      = 32'h000F_FFFF;

// -----------------------------------------------------------------------------
// Register reset words
// -----------------------------------------------------------------------------
localparam [31:0] BVR_RESET_CTRL         = {30'd0, BVR_RST_RAIL_EN};
localparam [31:0] BVR_RESET_PWM_CFG      = {8'd0, BVR_RST_IPH_LEAD, BVR_RST_ERR_ADV,
                                            BVR_RST_MIN_PULSE};
localparam [31:0] BVR_RESET_COMP_CLAMP   = {2'd0, BVR_RST_UMAX, 2'd0, BVR_RST_UMIN};
localparam [31:0] BVR_RESET_PROT_OC      = {12'd0, BVR_RST_OC_PERSIST, 6'd0,
                                            BVR_RST_OC_LIMIT};
localparam [31:0] BVR_RESET_PROT_VOLT    = {8'd0, BVR_RST_UV_COUNT, BVR_RST_UV_THR,
                                            BVR_RST_OV_THR};
localparam [31:0] BVR_RESET_SHARE        = {6'd0, BVR_RST_TRIM_LIMIT, 8'd0,
                                            BVR_RST_SHARE_PSHIFT, BVR_RST_SHARE_SHIFT};
localparam [31:0] BVR_RESET_DT_CFG       = {24'd0, BVR_RST_BACKOFF};
localparam [31:0] BVR_RESET_FE_ERR_CFG   = {5'd0, BVR_RST_SOFT_SHIFT, 24'd0};
localparam [31:0] BVR_RESET_FE_FROZEN    = {16'd0, BVR_RST_ERR_FROZEN};
localparam [31:0] BVR_RESET_FE_ERR_RANGE = {8'd0, BVR_RST_ERR_MAX, 8'd0, BVR_RST_ERR_MIN};
localparam [31:0] BVR_RESET_FE_IPH_RANGE = {6'd0, BVR_RST_IPH_MAX, 6'd0, BVR_RST_IPH_MIN};
localparam [31:0] BVR_RESET_FE_VI_RANGE  = {4'd0, BVR_RST_VI_MAX, 4'd0, BVR_RST_VI_MIN};
localparam [31:0] BVR_RESET_FE_ERR_CHAN  = {8'd0, BVR_RST_STALE, BVR_RST_STUCK_ERR,
                                            7'd0, BVR_RST_ERR_MEDIAN};
localparam [31:0] BVR_RESET_FE_IPH_CHAN  = {8'd0, BVR_RST_STALE, BVR_RST_STUCK_IPH,
                                            7'd0, BVR_RST_IPH_MEDIAN};
localparam [31:0] BVR_RESET_FE_VIN_CHAN  = {8'd0, BVR_RST_STALE, BVR_RST_STUCK_VIN,
                                            7'd0, BVR_RST_VIN_MEDIAN};
localparam [31:0] BVR_RESET_FE_IIN_CHAN  = {8'd0, BVR_RST_STALE, BVR_RST_STUCK_IIN,
                                            7'd0, BVR_RST_IIN_MEDIAN};
localparam [31:0] BVR_RESET_VSET         = {8'd0, BVR_RST_SLEW, 6'd0, BVR_RST_VSET};
localparam [31:0] BVR_RESET_SHED         = {8'd0, BVR_RST_DWELL, 7'd0, BVR_RST_AUTO_SHED,
                                            5'd0, BVR_RST_FORCE_N};
localparam [31:0] BVR_RESET_SHED_THR     = {6'd0, BVR_RST_SHED_THR, 6'd0, BVR_RST_ADD_THR};
localparam [31:0] BVR_RESET_ERR_BAND     = {24'd0, BVR_RST_ERR_BAND};
localparam [31:0] BVR_RESET_BAND_THR01   = {3'd0, BVR_RST_BAND_THR2, 3'd0, BVR_RST_BAND_THR1};
localparam [31:0] BVR_RESET_BAND_THR2H   = {3'd0, BVR_RST_BAND_HYST, 3'd0, BVR_RST_BAND_THR3};
localparam [31:0] BVR_RESET_DT_PAIR      = {16'd0, BVR_RST_DT, BVR_RST_DT};
localparam [31:0] BVR_RESET_FLOOR        = {16'd0, BVR_RST_FLOOR, BVR_RST_FLOOR};
localparam [31:0] BVR_RESET_OPT_CTRL     = {BVR_RST_OPT_STEP_MAX, BVR_RST_OPT_STEP,
                                            BVR_RST_OPT_CONV, 7'd0, BVR_RST_OPT_EN};
localparam [31:0] BVR_RESET_OPT_SETTLE   = {16'd0, BVR_RST_OPT_SETTLE};
localparam [31:0] BVR_RESET_PE_CFG       = {BVR_RST_PE_K, 4'd0, BVR_RST_PE_VAR_SHIFT,
                                            BVR_RST_PE_SETTLE, 3'd0, BVR_RST_PE_WIN};
localparam [31:0] BVR_RESET_PE_VAR_INIT  = BVR_RST_PE_VAR_INIT;
localparam [31:0] BVR_RESET_PE_LIMITS    = {6'd0, BVR_RST_PE_LOAD_DELTA,
                                            BVR_RST_PE_REJ_LIMIT};
localparam [31:0] BVR_RESET_LEARN_SEL    = {27'd0, BVR_RST_LEARN_SEL};
localparam [31:0] BVR_RESET_OPT_POOL     = {12'd0, BVR_RST_OPT_RERUNS, BVR_RST_OPT_TRIM_MAX,
                                            BVR_RST_OPT_PAIRS_MAX, BVR_RST_OPT_PAIRS};
localparam [31:0] BVR_RESET_PE_CONTRAST  = {16'd0, BVR_RST_PE_LOADC_LIM};
localparam [31:0] BVR_RESET_PE_PAIR      = {12'd0, BVR_RST_PE_OFFS_SHIFT, BVR_RST_PE_PAIR_LIMIT};
