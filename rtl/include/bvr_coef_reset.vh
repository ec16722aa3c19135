// =============================================================================
// bvr_coef_reset.vh : compensator bank reset values
// =============================================================================
// Included inside a module body.

// Six-phase bank: 175 kHz crossover, 52 degrees phase margin. The values are
// derived by dv/models/comp_design.py and typed in here; rerun it after any
// change to the plant, the sample advance or the error scaling.
localparam [15:0] BVR_RST_B0    = -16'sd16505;
localparam [15:0] BVR_RST_B1    =  16'sd32412;
localparam [15:0] BVR_RST_B2    = -16'sd15911;
localparam [15:0] BVR_RST_A1    =  16'sd3;
localparam [15:0] BVR_RST_A2    = -16'sd1;
localparam [15:0] BVR_RST_A3    =  16'sd0;
localparam [4:0]  BVR_RST_SHIFT =  5'd1;
