// =============================================================================
// bvr_dpwm.v : hybrid DPWM, counter, offsets and edge schedulers
// =============================================================================

module bvr_dpwm #(
    parameter integer RAILS = 1
) (
    input  wire                clk,
    input  wire                rst_n,

    // Commands
    input  wire [RAILS*14-1:0] bvr_comp_duty_i,
    input  wire [59:0]         bvr_prot_trim_i,
    input  wire [47:0]         bvr_opt_dt_lh_i,
    input  wire [47:0]         bvr_opt_dt_hl_i,
    input  wire [47:0]         bvr_opt_floor_lh_i,
    input  wire [47:0]         bvr_opt_floor_hl_i,
    input  wire [5:0]          bvr_seq_phase_on_i,
    input  wire [RAILS-1:0]    bvr_seq_all_off_i,
    input  wire [RAILS-1:0]    bvr_seq_crowbar_i,
    input  wire [5:0]          bvr_prot_oc_cut_i,

    // Configuration
    input  wire [7:0]          bvr_regs_min_pulse_i,
    input  wire [7:0]          bvr_regs_err_adv_i,
    input  wire [7:0]          bvr_regs_iph_lead_i,

    // Time base
    output wire                bvr_dpwm_period_o,
    output wire [8:0]          bvr_dpwm_cnt_o,

    // Gates and fine codes
    output wire [5:0]          bvr_dpwm_gate_hs_o,
    output wire [5:0]          bvr_dpwm_gate_ls_o,
    output wire [29:0]         bvr_dpwm_fine_hs_o,
    output wire [29:0]         bvr_dpwm_fine_ls_o,

    // Sample requests
    output wire [RAILS-1:0]    bvr_dpwm_err_req_o,
    output wire [5:0]          bvr_dpwm_iph_req_o,
    output wire [5:0]          bvr_dpwm_iph_pre_o,
    output wire                bvr_dpwm_vi_req_o,

    // Phase events
    output wire [5:0]          bvr_dpwm_start_o,
    output wire [5:0]          bvr_dpwm_latch_o,
    output wire [17:0]         bvr_dpwm_state_o
);

`include "bvr_defs.vh"

endmodule
