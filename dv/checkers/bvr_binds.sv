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
    .bvr_seq_nactive (bvr_seq_nactive),
    .bvr_dpwm_cnt    (bvr_dpwm_cnt),
    .bvr_dpwm_start  (bvr_dpwm_start),
    .bvr_seq_all_off (bvr_seq_all_off),
    .bvr_seq_crowbar (bvr_seq_crowbar),
    .bvr_prot_oc_cut (bvr_prot_oc_cut)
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
    .bvr_pe_verdict    (bvr_pe_verdict),
    .bvr_opt_group_rail(bvr_opt_group_rail),
    .bvr_opt_group_type(bvr_opt_group_type),
    .bvr_opt_group_delta(bvr_opt_group_delta),
    .bvr_pe_pair_flag  (bvr_pe_pair_flag)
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
    .oc_cut  (bvr_prot_oc_cut_i),
    .err_req (bvr_dpwm_err_req_o),
    .err_adv (bvr_regs_err_adv_i)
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
    .group_first(bvr_opt_group_first_o),
    .group_abort(bvr_opt_group_abort_o),
    .result     (bvr_pe_verdict_vld_i),
    .group_flag (bvr_pe_group_flag_i),
    .pair_flag  (bvr_pe_pair_flag_i),
    .pair_done  (bvr_pe_pair_done_i),
    .verdict    (bvr_pe_verdict_i),
    .reruns     (bvr_regs_opt_reruns_i)
);

// -----------------------------------------------------------------------------
// Cover points of the verification plan
// -----------------------------------------------------------------------------
bind bvr_top bvr_cover_chk #(
    .RAILS(RAILS)
) u_cover_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .bvr_dpwm_period     (bvr_dpwm_period),
    .bvr_dpwm_cnt        (bvr_dpwm_cnt),
    .bvr_dpwm_state      (bvr_dpwm_state),
    .bvr_seq_state       (bvr_seq_state),
    .bvr_seq_nactive     (bvr_seq_nactive),
    .bvr_seq_crowbar     (bvr_seq_crowbar),
    .bvr_seq_fault       (bvr_seq_fault),
    .bvr_pe_busy         (bvr_pe_busy),
    .bvr_opt_group_start (bvr_opt_group_start),
    .bvr_opt_group_first (bvr_opt_group_first),
    .bvr_prot_shoot      (bvr_prot_shoot),
    .bvr_prot_oc_cut     (bvr_prot_oc_cut),
    .bvr_fe_rej_evt      (bvr_fe_rej_evt),
    .bvr_regs_cnt_clr    (bvr_regs_cnt_clr),
    .bvr_regs_commit_read(u_regs.commit_read),
    .bvr_psel_i          (bvr_psel_i),
    .bvr_penable_i       (bvr_penable_i),
    .bvr_pwrite_i        (bvr_pwrite_i),
    .bvr_paddr_i         (bvr_paddr_i),
    .bvr_pready_o        (bvr_pready_o),
    .bvr_pslverr_o       (bvr_pslverr_o)
);

bind bvr_pwrest bvr_cover_pe_chk #(
    .RAILS (RAILS),
    .LOAD_W(LOAD_W)
) u_cover_pe_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .open                  (open),
    .close                 (close),
    .seq_d                 (seq_d),
    .seq_q                 (seq_q),
    .win_q                 (win_q),
    .order_q               (order_q),
    .busy_q                (busy_q),
    .hist_vld_q            (hist_vld_q),
    .rej_over              (rej_over),
    .c2_vld_q              (c2_vld_q),
    .c2_flag_q             (c2_flag_q),
    .c2_cmp_q              (c2_cmp_q),
    .over                  (over),
    .state_q               (state_q),
    .nactive_q             (nactive_q),
    .band_q                (band_q),
    .load_acc_q            (load_acc_q),
    .bvr_fe_err_vld_i      (bvr_fe_err_vld_i),
    .bvr_fe_verr_i         (bvr_fe_verr_i),
    .bvr_seq_state_i       (bvr_seq_state_i),
    .bvr_seq_nactive_i     (bvr_seq_nactive_i),
    .bvr_opt_band_i        (bvr_opt_band_i),
    .bvr_prot_shoot_i      (bvr_prot_shoot_i),
    .bvr_regs_dt_wr_i      (bvr_regs_dt_wr_i),
    .bvr_regs_floor_wr_i   (bvr_regs_floor_wr_i),
    .bvr_regs_err_band_i   (bvr_regs_err_band_i),
    .bvr_regs_pe_var_load_i(bvr_regs_pe_var_load_i),
    .bvr_pe_verdict_vld_o  (bvr_pe_verdict_vld_o),
    .bvr_pe_group_flag_o   (bvr_pe_group_flag_o),
    .last_close            (last_close),
    .loadc_vld             (loadc_vld),
    .loadc_flag            (loadc_flag),
    .group_flag_q          (group_flag_q),
    .reg_lost_q            (reg_lost_q),
    .abort                 (abort),
    .bvr_regs_pe_contrast_i(bvr_regs_pe_contrast_i)
);

bind bvr_dtopt_ctrl bvr_cover_opt_chk #(
    .RAILS(RAILS)
) u_cover_opt_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .period_i       (period_i),
    .enable_i       (enable_i),
    .shoot_i        (shoot_i),
    .band_load_i    (band_load_i),
    .regulate       (regulate),
    .sw_edges       (sw_edges),
    .member_q       (member_q),
    .state_q        (state_q),
    .open_q         (open_q),
    .rail_q         (rail_q),
    .verdict_q      (verdict_q),
    .pairs_q        (pairs_q),
    .pair_limit     (pair_limit),
    .pe_result_i    (pe_result_i),
    .pe_group_flag_i(pe_group_flag_i),
    .moved_cur_q    (moved_cur_q),
    .early_cur_q    (early_cur_q),
    .step_cur_q     (step_cur_q),
    .step_limit     (step_limit),
    .skip           (skip),
    .held_q         (held_q),
    .decided        (decided),
    .new_conv       (new_conv),
    .common_q       (common_q),
    .conv_q         (conv_q),
    .slot_q         (slot_q)
);

bind bvr_dtopt_edge bvr_cover_edge_chk u_cover_edge_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .update_i     (update_i),
    .opt_wr_i     (opt_wr_i),
    .band_load_i  (band_load_i),
    .sw_dt_wr_i   (sw_dt_wr_i),
    .sw_floor_wr_i(sw_floor_wr_i),
    .shoot_i      (shoot_i),
    .shoot_dt_i   (shoot_dt_i),
    .floor_o      (floor_o)
);

bind bvr_regs_status bvr_cover_regs_chk u_cover_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .irq_set         (irq_set[4:0]),
    .irq_clear       (irq_clear[4:0]),
    .irq_status_q    (irq_status_q[4:0]),
    .irq_enable_write(irq_enable_write[4:0]),
    .pwdata          (pwdata_i[4:0]),
    .commit_on_pending(|(commit_set & commit_pend_q & ~commit_arm)),
    .commit_on_armed  (|(commit_set & (commit_arm | commit_armed_q)))
);

bind bvr_seq_rail bvr_cover_seq_chk u_cover_seq_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fault_clr_i(fault_clr_i),
    .fault_set  (fault_set)
);
