// =============================================================================
// bvr_protect.v : current sharing, overcurrent and voltage protection
// =============================================================================

module bvr_protect #(
    parameter integer RAILS = 1
) (
    input  wire                 clk,
    input  wire                 rst_n,

    // Samples
    input  wire [5:0]           bvr_fe_iph_raw_vld_i,
    input  wire [59:0]          bvr_fe_iph_raw_i,
    input  wire [5:0]           bvr_fe_iph_raw_pre_i,
    input  wire [5:0]           bvr_fe_iph_vld_i,
    input  wire [59:0]          bvr_fe_iph_i,
    input  wire [5:0]           bvr_fe_iph_pre_i,
    input  wire [RAILS-1:0]     bvr_fe_err_vld_i,
    input  wire [RAILS*8-1:0]   bvr_fe_verr_i,
    input  wire [5:0]           bvr_sync_stage_fault_i,
    input  wire [5:0]           bvr_sync_shoot_i,

    // State
    input  wire [5:0]           bvr_seq_phase_on_i,
    input  wire [RAILS*3-1:0]   bvr_seq_nactive_i,
    input  wire [RAILS*2-1:0]   bvr_seq_state_i,
    input  wire                 bvr_dpwm_period_i,

    // Configuration
    input  wire [9:0]           bvr_regs_oc_limit_i,
    input  wire [3:0]           bvr_regs_oc_persist_i,
    input  wire [7:0]           bvr_regs_ov_thr_i,
    input  wire [7:0]           bvr_regs_uv_thr_i,
    input  wire [7:0]           bvr_regs_uv_count_i,
    input  wire [3:0]           bvr_regs_share_shift_i,
    input  wire [9:0]           bvr_regs_trim_limit_i,
    input  wire                 bvr_regs_cnt_clr_i,

    // Outputs
    output wire [5:0]           bvr_prot_oc_cut_o,
    output wire [59:0]          bvr_prot_trim_o,
    output wire [RAILS*4-1:0]   bvr_prot_fault_o,
    output wire [5:0]           bvr_prot_shoot_o,
    output wire [RAILS*13-1:0]  bvr_prot_irail_o,
    output wire                 bvr_prot_irail_vld_o,
    output wire [15:0]          bvr_prot_oc_cnt_o,
    output wire [95:0]          bvr_prot_shoot_cnt_o,
    output wire                 bvr_prot_oc_evt_o
);

`include "bvr_defs.vh"

endmodule
