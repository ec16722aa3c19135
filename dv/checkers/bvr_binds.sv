// =============================================================================
// bvr_binds.sv : checker and reference model binds on bvr_top
// =============================================================================

`timescale 1ps / 1ps

bind bvr_top bvr_gate_chk u_gate_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bvr_gate_hs_o   (bvr_gate_hs_o),
    .bvr_gate_ls_o   (bvr_gate_ls_o),
    .bvr_fine_hs_o   (bvr_fine_hs_o),
    .bvr_fine_ls_o   (bvr_fine_ls_o),
    .bvr_dpwm_latch  (bvr_dpwm_latch),
    .bvr_dpwm_start  (bvr_dpwm_start),
    .bvr_opt_floor_lh(bvr_opt_floor_lh),
    .bvr_opt_floor_hl(bvr_opt_floor_hl)
);

bind bvr_top bvr_offset_chk #(
    .RAILS(RAILS)
) u_offset_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bvr_gate_ls_o   (bvr_gate_ls_o),
    .bvr_fine_ls_o   (bvr_fine_ls_o),
    .bvr_seq_phase_on(bvr_seq_phase_on),
    .bvr_seq_state   (bvr_seq_state),
    .bvr_seq_nactive (bvr_seq_nactive)
);

// The write selects are read from inside the register block and zero-extended.
/* verilator lint_off WIDTHEXPAND */
bind bvr_top bvr_apb_chk #(
    .RAILS(RAILS)
) u_apb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rst_block_n  (bvr_rst_n),
    .bvr_psel_i   (bvr_psel_i),
    .bvr_penable_i(bvr_penable_i),
    .bvr_pwrite_i (bvr_pwrite_i),
    .bvr_paddr_i  (bvr_paddr_i),
    .bvr_pwdata_i (bvr_pwdata_i),
    .bvr_pstrb_i  (bvr_pstrb_i),
    .bvr_pprot_i  (bvr_pprot_i),
    .bvr_prdata_o (bvr_prdata_o),
    .bvr_pready_o (bvr_pready_o),
    .bvr_pslverr_o(bvr_pslverr_o),
    .bvr_irq_o    (bvr_irq_o),
    .apb_write    (u_regs.apb_write),
    .wsel         (u_regs.u_apb.wsel_q)
);
/* verilator lint_on WIDTHEXPAND */

bind bvr_top bvr_edge_model #(
    .RAILS(RAILS)
) u_edge_model (
    .clk               (clk),
    .rst_n             (rst_n),
    .bvr_gate_hs_o     (bvr_gate_hs_o),
    .bvr_gate_ls_o     (bvr_gate_ls_o),
    .bvr_fine_hs_o     (bvr_fine_hs_o),
    .bvr_fine_ls_o     (bvr_fine_ls_o),
    .bvr_dpwm_latch    (bvr_dpwm_latch),
    .bvr_dpwm_start    (bvr_dpwm_start),
    .bvr_comp_duty     (bvr_comp_duty),
    .bvr_prot_trim     (bvr_prot_trim),
    .bvr_opt_dt_lh     (bvr_opt_dt_lh),
    .bvr_opt_dt_hl     (bvr_opt_dt_hl),
    .bvr_opt_floor_lh  (bvr_opt_floor_lh),
    .bvr_opt_floor_hl  (bvr_opt_floor_hl),
    .bvr_regs_min_pulse(bvr_regs_min_pulse),
    .bvr_seq_state     (bvr_seq_state),
    .bvr_seq_nactive   (bvr_seq_nactive),
    .bvr_seq_phase_on  (bvr_seq_phase_on),
    .bvr_prot_oc_cut   (bvr_prot_oc_cut),
    .bvr_seq_all_off   (bvr_seq_all_off),
    .bvr_seq_crowbar   (bvr_seq_crowbar)
);

bind bvr_top bvr_comp_ref #(
    .RAILS(RAILS)
) u_comp_ref (
    .clk              (clk),
    .rst_n            (rst_n),
    .bvr_err_req_o    (bvr_err_req_o),
    .bvr_err_vld_i    (bvr_err_vld_i),
    .bvr_err_data_i   (bvr_err_data_i),
    .bvr_psel_i       (bvr_psel_i),
    .bvr_penable_i    (bvr_penable_i),
    .bvr_pwrite_i     (bvr_pwrite_i),
    .bvr_paddr_i      (bvr_paddr_i),
    .bvr_pwdata_i     (bvr_pwdata_i),
    .bvr_pstrb_i      (bvr_pstrb_i),
    .bvr_pready_o     (bvr_pready_o),
    .bvr_pslverr_o    (bvr_pslverr_o),
    .bvr_dpwm_period  (bvr_dpwm_period),
    .bvr_seq_state    (bvr_seq_state),
    .bvr_seq_nactive  (bvr_seq_nactive),
    .bvr_comp_duty    (bvr_comp_duty),
    .bvr_comp_duty_vld(bvr_comp_duty_vld),
    .bvr_seq_preset   (bvr_seq_preset),
    .bvr_seq_preset_duty(bvr_seq_preset_duty)
);

bind bvr_top bvr_opt_ref #(
    .RAILS(RAILS)
) u_opt_ref (
    .clk               (clk),
    .rst_n             (rst_n),
    .bvr_gate_hs_o     (bvr_gate_hs_o),
    .bvr_gate_ls_o     (bvr_gate_ls_o),
    .bvr_fine_hs_o     (bvr_fine_hs_o),
    .bvr_fine_ls_o     (bvr_fine_ls_o),
    .bvr_err_vld_i     (bvr_err_vld_i),
    .bvr_err_data_i    (bvr_err_data_i),
    .bvr_vset_code_o   (bvr_vset_code_o),
    .bvr_iph_req_o     (bvr_iph_req_o),
    .bvr_iph_vld_i     (bvr_iph_vld_i),
    .bvr_iph_data_i    (bvr_iph_data_i),
    .bvr_vin_req_o     (bvr_vin_req_o),
    .bvr_vin_vld_i     (bvr_vin_vld_i),
    .bvr_vin_data_i    (bvr_vin_data_i),
    .bvr_iin_req_o     (bvr_iin_req_o),
    .bvr_iin_vld_i     (bvr_iin_vld_i),
    .bvr_iin_data_i    (bvr_iin_data_i),
    .bvr_shoot_i       (bvr_shoot_i),
    .bvr_psel_i        (bvr_psel_i),
    .bvr_penable_i     (bvr_penable_i),
    .bvr_pwrite_i      (bvr_pwrite_i),
    .bvr_paddr_i       (bvr_paddr_i),
    .bvr_pwdata_i      (bvr_pwdata_i),
    .bvr_pstrb_i       (bvr_pstrb_i),
    .bvr_prdata_o      (bvr_prdata_o),
    .bvr_pready_o      (bvr_pready_o),
    .bvr_pslverr_o     (bvr_pslverr_o),
    .bvr_dpwm_period   (bvr_dpwm_period),
    .bvr_dpwm_latch    (bvr_dpwm_latch),
    .bvr_opt_dt_lh     (bvr_opt_dt_lh),
    .bvr_opt_dt_hl     (bvr_opt_dt_hl),
    .bvr_opt_floor_lh  (bvr_opt_floor_lh),
    .bvr_opt_floor_hl  (bvr_opt_floor_hl),
    .bvr_seq_state     (bvr_seq_state),
    .bvr_seq_nactive   (bvr_seq_nactive),
    .bvr_seq_phase_on  (bvr_seq_phase_on),
    .bvr_prot_shoot    (bvr_prot_shoot),
    .bvr_opt_group_start(bvr_opt_group_start),
    .bvr_opt_group_order(bvr_opt_group_order),
    .bvr_opt_group_first(bvr_opt_group_first),
    .bvr_opt_group_abort(bvr_opt_group_abort),
    .bvr_pe_group_begin(bvr_pe_group_begin),
    .bvr_pe_verdict_vld(bvr_pe_verdict_vld),
    .bvr_pe_verdict    (bvr_pe_verdict)
);

// -----------------------------------------------------------------------------
// Unit checkers without a bind of their own
// -----------------------------------------------------------------------------
bind bvr_dpwm bvr_dpwm_chk #(
    .RAILS(RAILS)
) u_dpwm_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .period  (bvr_dpwm_period_o),
    .cnt     (bvr_dpwm_cnt_o),
    .gate_hs (bvr_dpwm_gate_hs_o),
    .gate_ls (bvr_dpwm_gate_ls_o),
    .fine_hs (bvr_dpwm_fine_hs_o),
    .fine_ls (bvr_dpwm_fine_ls_o),
    .start   (bvr_dpwm_start_o),
    .state   (bvr_dpwm_state_o),
    .latch   (bvr_dpwm_latch_o),
    .phase_on(bvr_seq_phase_on_i),
    .all_off (bvr_seq_all_off_i),
    .crowbar (bvr_seq_crowbar_i),
    .oc_cut  (bvr_prot_oc_cut_i)
);

bind bvr_comp bvr_comp_chk #(.RAILS(RAILS)) u_comp_chk (.*);

bind bvr_pwrest bvr_pwrest_chk #(.RAILS(RAILS)) u_pwrest_chk (.*);

bind bvr_dtopt bvr_dtopt_move_chk #(
    .RAILS(RAILS)
) u_dtopt_move_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .period     (bvr_dpwm_period_i),
    .dt_wr      (bvr_regs_dt_wr_i),
    .floor_wr   (bvr_regs_floor_wr_i),
    .shoot      (bvr_prot_shoot_i),
    .shoot_hold (shoot_hold_q),
    .live_lh    (bvr_opt_dt_lh_o),
    .live_hl    (bvr_opt_dt_hl_o),
    .floor_lh   (bvr_opt_floor_lh_o),
    .floor_hl   (bvr_opt_floor_hl_o),
    .band_load  (band_load),
    .opt_wr     (opt_wr),
    .member     (opt_member),
    .group_start(bvr_opt_group_start_o),
    .group_first(bvr_opt_group_first_o)
);
