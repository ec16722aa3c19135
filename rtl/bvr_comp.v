// =============================================================================
// bvr_comp.v : three-pole two-zero compensator, shared MAC
// =============================================================================

module bvr_comp #(
    parameter integer RAILS = 1
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [RAILS-1:0]     bvr_fe_err_vld_i,
    input  wire [RAILS*16-1:0]  bvr_fe_err_i,
    input  wire [RAILS-1:0]     bvr_seq_run_i,
    input  wire [RAILS*96-1:0]  bvr_regs_coef_i,
    input  wire [RAILS*5-1:0]   bvr_regs_shift_i,
    input  wire [RAILS-1:0]     bvr_regs_commit_i,
    input  wire [13:0]          bvr_regs_umin_i,
    input  wire [13:0]          bvr_regs_umax_i,
    output wire [RAILS-1:0]     bvr_comp_commit_done_o,
    output wire [RAILS*14-1:0]  bvr_comp_duty_o,
    output wire [RAILS-1:0]     bvr_comp_duty_vld_o
);

`include "bvr_defs.vh"

endmodule
