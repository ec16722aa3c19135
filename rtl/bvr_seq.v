// =============================================================================
// bvr_seq.v : rail sequencer, soft start, shedding and fault latch
// =============================================================================

module bvr_seq #(
    parameter integer RAILS = 1
) (
    input  wire                 clk,
    input  wire                 rst_n,

    // Enables and configuration
    input  wire [RAILS-1:0]     bvr_sync_rail_en_i,
    input  wire [RAILS-1:0]     bvr_regs_rail_en_i,
    input  wire [RAILS*10-1:0]  bvr_regs_vset_i,
    input  wire [RAILS*8-1:0]   bvr_regs_slew_i,
    input  wire [RAILS*3-1:0]   bvr_regs_force_n_i,
    input  wire [RAILS-1:0]     bvr_regs_auto_shed_i,
    input  wire [RAILS*8-1:0]   bvr_regs_dwell_i,
    input  wire [RAILS*10-1:0]  bvr_regs_add_thr_i,
    input  wire [RAILS*10-1:0]  bvr_regs_shed_thr_i,
    input  wire [RAILS*8-1:0]   bvr_regs_err_band_i,
    input  wire [RAILS*8-1:0]   bvr_regs_fault_clr_i,

    // Measurements and fault events
    input  wire [RAILS*13-1:0]  bvr_prot_irail_i,
    input  wire                 bvr_prot_irail_vld_i,
    input  wire [RAILS-1:0]     bvr_fe_err_vld_i,
    input  wire [RAILS*8-1:0]   bvr_fe_verr_i,
    input  wire [RAILS*4-1:0]   bvr_prot_fault_i,
    input  wire [RAILS-1:0]     bvr_fe_err_stale_i,
    input  wire [RAILS-1:0]     bvr_fe_err_frozen_i,
    input  wire [RAILS-1:0]     bvr_opt_shoot_fault_i,
    input  wire                 bvr_dpwm_period_i,

    // Outputs
    output wire [RAILS*2-1:0]   bvr_seq_state_o,
    output wire [RAILS*10-1:0]  bvr_seq_vset_o,
    output wire [5:0]           bvr_seq_phase_on_o,
    output wire [RAILS*3-1:0]   bvr_seq_nactive_o,
    output wire [RAILS-1:0]     bvr_seq_run_o,
    output wire [RAILS-1:0]     bvr_seq_all_off_o,
    output wire [RAILS-1:0]     bvr_seq_crowbar_o,
    output wire [RAILS*8-1:0]   bvr_seq_fault_o,
    output wire [RAILS-1:0]     bvr_seq_fault_evt_o
);

`include "bvr_defs.vh"

endmodule
