// =============================================================================
// bvr_dtopt.v : dead-time store, floors, bands and optimizer
// =============================================================================

module bvr_dtopt #(
    parameter integer RAILS = 1
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  bvr_dpwm_period_i,

    // Software writes, applied at the period boundary
    input  wire [5:0]            bvr_regs_dt_wr_i,
    input  wire [47:0]           bvr_regs_dt_lh_i,
    input  wire [47:0]           bvr_regs_dt_hl_i,
    input  wire [5:0]            bvr_regs_floor_wr_i,
    input  wire [47:0]           bvr_regs_floor_lh_i,
    input  wire [47:0]           bvr_regs_floor_hl_i,

    // Configuration
    input  wire [RAILS*64-1:0]   bvr_regs_table_i,
    input  wire [RAILS*39-1:0]   bvr_regs_band_thr_i,
    input  wire [RAILS*13-1:0]   bvr_regs_band_hyst_i,
    input  wire [7:0]            bvr_regs_backoff_i,

    // Measurements and state
    input  wire [RAILS*13-1:0]   bvr_prot_irail_i,
    input  wire                  bvr_prot_irail_vld_i,
    input  wire [5:0]            bvr_prot_shoot_i,
    input  wire [RAILS*2-1:0]    bvr_seq_state_i,

    // Outputs
    output wire [47:0]           bvr_opt_dt_lh_o,
    output wire [47:0]           bvr_opt_dt_hl_o,
    output wire [47:0]           bvr_opt_floor_lh_o,
    output wire [47:0]           bvr_opt_floor_hl_o,
    output wire [RAILS*2-1:0]    bvr_opt_band_o,
    output wire [RAILS-1:0]      bvr_opt_shoot_fault_o
);

`include "bvr_defs.vh"

endmodule
