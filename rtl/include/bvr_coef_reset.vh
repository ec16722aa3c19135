// =============================================================================
// bvr_coef_reset.vh : compensator bank reset values
// =============================================================================
// Included inside a module body.

localparam [15:0] BVR_RST_B0    = 16'd0;
localparam [15:0] BVR_RST_B1    = 16'd0;
localparam [15:0] BVR_RST_B2    = 16'd0;
localparam [15:0] BVR_RST_A1    = 16'd0;
localparam [15:0] BVR_RST_A2    = 16'd0;
localparam [15:0] BVR_RST_A3    = 16'd0;
localparam [4:0]  BVR_RST_SHIFT = 5'd0;
