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
localparam [11:0] BVR_REG_FE_ERR_RANGE  = 12'h040;
localparam [11:0] BVR_REG_FE_ERR_CFG    = 12'h044;
localparam [11:0] BVR_REG_FE_ERR_FROZEN = 12'h048;
localparam [11:0] BVR_REG_FE_IPH_RANGE  = 12'h04C;
localparam [11:0] BVR_REG_FE_IPH_CFG    = 12'h050;
localparam [11:0] BVR_REG_FE_VIN_RANGE  = 12'h054;
localparam [11:0] BVR_REG_FE_VIN_CFG    = 12'h058;
localparam [11:0] BVR_REG_FE_IIN_RANGE  = 12'h05C;
localparam [11:0] BVR_REG_FE_IIN_CFG    = 12'h060;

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
// Reset values
// -----------------------------------------------------------------------------
localparam [31:0] BVR_ID_VALUE        = 32'h4256_5243;
localparam [7:0]  BVR_RST_MIN_PULSE   = 8'd32;
localparam [7:0]  BVR_RST_ERR_ADV     = 8'd48;
localparam [7:0]  BVR_RST_IPH_LEAD    = 8'd24;
localparam [13:0] BVR_RST_UMIN        = 14'd64;
localparam [13:0] BVR_RST_UMAX        = 14'd8192;
localparam [9:0]  BVR_RST_OC_LIMIT    = 10'd400;
localparam [3:0]  BVR_RST_OC_PERSIST  = 4'd8;
localparam [7:0]  BVR_RST_OV_THR      = 8'd50;
localparam [7:0]  BVR_RST_UV_THR      = 8'hCE;
localparam [7:0]  BVR_RST_UV_COUNT    = 8'd8;
localparam [3:0]  BVR_RST_SHARE_SHIFT = 4'd6;
localparam [9:0]  BVR_RST_TRIM_LIMIT  = 10'd256;
localparam [7:0]  BVR_RST_BACKOFF     = 8'd8;

localparam [7:0]  BVR_RST_ERR_MIN     = 8'h80;
localparam [7:0]  BVR_RST_ERR_MAX     = 8'h7F;
localparam [15:0] BVR_RST_ERR_FROZEN  = 16'd1024;
localparam [9:0]  BVR_RST_IPH_MIN     = 10'h200;
localparam [9:0]  BVR_RST_IPH_MAX     = 10'h1FF;
localparam [11:0] BVR_RST_VI_MIN      = 12'd0;
localparam [11:0] BVR_RST_VI_MAX      = 12'd4095;
localparam [7:0]  BVR_RST_STALE       = 8'd64;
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
