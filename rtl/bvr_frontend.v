// =============================================================================
// bvr_frontend.v : sample front end, checks and filters
// =============================================================================

module bvr_frontend #(
    parameter integer RAILS = 1
) (
    input  wire                clk,
    input  wire                rst_n,

    // ADC ports
    input  wire [RAILS-1:0]    bvr_err_vld_i,
    input  wire [RAILS*8-1:0]  bvr_err_data_i,
    input  wire [5:0]          bvr_iph_vld_i,
    input  wire [59:0]         bvr_iph_data_i,
    input  wire                bvr_vin_vld_i,
    input  wire [11:0]         bvr_vin_data_i,
    input  wire                bvr_iin_vld_i,
    input  wire [11:0]         bvr_iin_data_i,

    // Requests and state
    input  wire [RAILS-1:0]    bvr_dpwm_err_req_i,
    input  wire [5:0]          bvr_dpwm_iph_req_i,
    input  wire [5:0]          bvr_dpwm_iph_pre_i,
    input  wire                bvr_dpwm_vi_req_i,
    input  wire [RAILS*3-1:0]  bvr_seq_nactive_i,
    input  wire [RAILS-1:0]    bvr_seq_run_i,
    input  wire                bvr_pe_win_start_i,

    // Configuration
    input  wire [7:0]          bvr_regs_err_min_i,
    input  wire [7:0]          bvr_regs_err_max_i,
    input  wire                bvr_regs_err_med_i,
    input  wire [7:0]          bvr_regs_err_stuck_i,
    input  wire [7:0]          bvr_regs_err_stale_i,
    input  wire [15:0]         bvr_regs_err_frozen_i,
    input  wire [9:0]          bvr_regs_iph_min_i,
    input  wire [9:0]          bvr_regs_iph_max_i,
    input  wire                bvr_regs_iph_med_i,
    input  wire [7:0]          bvr_regs_iph_stuck_i,
    input  wire [7:0]          bvr_regs_iph_stale_i,
    input  wire [11:0]         bvr_regs_vin_min_i,
    input  wire [11:0]         bvr_regs_vin_max_i,
    input  wire                bvr_regs_vin_med_i,
    input  wire [7:0]          bvr_regs_vin_stuck_i,
    input  wire [7:0]          bvr_regs_vin_stale_i,
    input  wire [11:0]         bvr_regs_iin_min_i,
    input  wire [11:0]         bvr_regs_iin_max_i,
    input  wire                bvr_regs_iin_med_i,
    input  wire [7:0]          bvr_regs_iin_stuck_i,
    input  wire [7:0]          bvr_regs_iin_stale_i,
    input  wire                bvr_regs_cnt_clr_i,

    // Error to compensator and protection
    output wire [RAILS-1:0]    bvr_fe_err_vld_o,
    output wire [RAILS*16-1:0] bvr_fe_err_o,
    output wire [RAILS*8-1:0]  bvr_fe_verr_o,

    // Phase current, raw and filtered
    output wire [5:0]          bvr_fe_iph_raw_vld_o,
    output wire [59:0]         bvr_fe_iph_raw_o,
    output wire [5:0]          bvr_fe_iph_raw_pre_o,
    output wire [5:0]          bvr_fe_iph_vld_o,
    output wire [59:0]         bvr_fe_iph_o,
    output wire [5:0]          bvr_fe_iph_pre_o,

    // Input voltage and current pair
    output wire                bvr_fe_vi_vld_o,
    output wire [11:0]         bvr_fe_vin_o,
    output wire [11:0]         bvr_fe_iin_o,
    output wire [15:0]         bvr_fe_win_rej_o,

    // Counters and events
    output wire [159:0]        bvr_fe_rej_cnt_o,
    output wire [RAILS-1:0]    bvr_fe_err_stale_o,
    output wire [RAILS-1:0]    bvr_fe_err_frozen_o,
    output wire                bvr_fe_rej_evt_o
);

`include "bvr_defs.vh"

endmodule
