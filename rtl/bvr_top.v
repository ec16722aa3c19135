// =============================================================================
// bvr_top.v : multiphase buck controller top level
// =============================================================================

module bvr_top #(
    parameter integer RAILS = 1
) (
    input  wire                clk,
    input  wire                rst_n,

    // -------------------------------------------------------------------------
    // Output error ADC, set point and rail enable, per rail
    // -------------------------------------------------------------------------
    output wire [RAILS-1:0]    bvr_err_req_o,
    input  wire [RAILS-1:0]    bvr_err_vld_i,
    input  wire [RAILS*8-1:0]  bvr_err_data_i,
    output wire [RAILS*10-1:0] bvr_vset_code_o,
    input  wire [RAILS-1:0]    bvr_rail_en_i,

    // -------------------------------------------------------------------------
    // Phase current ADC, one channel per phase
    // -------------------------------------------------------------------------
    output wire [5:0]          bvr_iph_req_o,
    input  wire [5:0]          bvr_iph_vld_i,
    input  wire [59:0]         bvr_iph_data_i,

    // -------------------------------------------------------------------------
    // Input voltage and current ADC
    // -------------------------------------------------------------------------
    output wire                bvr_vin_req_o,
    input  wire                bvr_vin_vld_i,
    input  wire [11:0]         bvr_vin_data_i,
    output wire                bvr_iin_req_o,
    input  wire                bvr_iin_vld_i,
    input  wire [11:0]         bvr_iin_data_i,

    // -------------------------------------------------------------------------
    // Power stages
    // -------------------------------------------------------------------------
    input  wire [5:0]          bvr_stage_fault_i,
    input  wire [5:0]          bvr_shoot_i,
    output wire [5:0]          bvr_gate_hs_o,
    output wire [5:0]          bvr_gate_ls_o,
    output wire [29:0]         bvr_fine_hs_o,
    output wire [29:0]         bvr_fine_ls_o,

    // -------------------------------------------------------------------------
    // APB4 slave and interrupt
    // -------------------------------------------------------------------------
    input  wire                bvr_psel_i,
    input  wire                bvr_penable_i,
    input  wire                bvr_pwrite_i,
    input  wire [11:0]         bvr_paddr_i,
    input  wire [31:0]         bvr_pwdata_i,
    input  wire [3:0]          bvr_pstrb_i,
    input  wire [2:0]          bvr_pprot_i,
    output wire [31:0]         bvr_prdata_o,
    output wire                bvr_pready_o,
    output wire                bvr_pslverr_o,
    output wire                bvr_irq_o
);

`include "bvr_defs.vh"

  // ---------------------------------------------------------------------------
  // Reset and synchronizers
  // ---------------------------------------------------------------------------
  wire                         bvr_rst_n;
  wire [RAILS-1:0]             bvr_sync_rail_en;
  wire [5:0]                   bvr_sync_stage_fault;
  wire [5:0]                   bvr_sync_shoot;

  bvr_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_sync_n (bvr_rst_n)
  );

  bvr_sync #(
      .WIDTH (RAILS + 12)
  ) u_sync (
      .clk     (clk),
      .rst_n   (bvr_rst_n),
      .async_i ({bvr_shoot_i, bvr_stage_fault_i, bvr_rail_en_i}),
      .sync_o  ({bvr_sync_shoot, bvr_sync_stage_fault, bvr_sync_rail_en})
  );

  // ---------------------------------------------------------------------------
  // Nets between units
  // ---------------------------------------------------------------------------
  // DPWM
  wire                         bvr_dpwm_period;
  wire [BVR_CNT_W-1:0]         bvr_dpwm_cnt;
  wire [RAILS-1:0]             bvr_dpwm_err_req;
  wire [5:0]                   bvr_dpwm_iph_req;
  wire [5:0]                   bvr_dpwm_iph_pre;
  wire                         bvr_dpwm_vi_req;
  wire [5:0]                   bvr_dpwm_start;
  wire [5:0]                   bvr_dpwm_latch;
  wire [17:0]                  bvr_dpwm_state;

  // Front end
  wire [RAILS-1:0]             bvr_fe_err_vld;
  wire [RAILS*BVR_ERRS_W-1:0]  bvr_fe_err;
  wire [RAILS*BVR_ERR_W-1:0]   bvr_fe_verr;
  wire [5:0]                   bvr_fe_iph_raw_vld;
  wire [59:0]                  bvr_fe_iph_raw;
  wire [5:0]                   bvr_fe_iph_raw_pre;
  wire [5:0]                   bvr_fe_iph_vld;
  wire [59:0]                  bvr_fe_iph;
  wire [5:0]                   bvr_fe_iph_pre;
  wire                         bvr_fe_vi_vld;
  wire [11:0]                  bvr_fe_vin;
  wire [11:0]                  bvr_fe_iin;
  wire [15:0]                  bvr_fe_win_rej;
  wire [159:0]                 bvr_fe_rej_cnt;
  wire [RAILS-1:0]             bvr_fe_err_stale;
  wire                         bvr_fe_rej_evt;

  // Compensator
  wire [RAILS-1:0]             bvr_comp_commit_done;
  wire [RAILS*BVR_DUTY_W-1:0]  bvr_comp_duty;
  wire [RAILS-1:0]             bvr_comp_duty_vld;

  // Balance and protection
  wire [5:0]                   bvr_prot_oc_cut;
  wire [59:0]                  bvr_prot_trim;
  wire [RAILS*BVR_PFLT_W-1:0]  bvr_prot_fault;
  wire [5:0]                   bvr_prot_shoot;
  wire [RAILS*BVR_IRAIL_W-1:0] bvr_prot_irail;
  wire                         bvr_prot_irail_vld;
  wire [15:0]                  bvr_prot_oc_cnt;
  wire [95:0]                  bvr_prot_shoot_cnt;
  wire                         bvr_prot_oc_evt;

  // Sequencer
  wire [RAILS*2-1:0]           bvr_seq_state;
  wire [RAILS*BVR_VSET_W-1:0]  bvr_seq_vset;
  wire [5:0]                   bvr_seq_phase_on;
  wire [RAILS*BVR_NACT_W-1:0]  bvr_seq_nactive;
  wire [RAILS-1:0]             bvr_seq_run;
  wire [RAILS-1:0]             bvr_seq_all_off;
  wire [RAILS-1:0]             bvr_seq_crowbar;
  wire [RAILS*BVR_FAULTS-1:0]  bvr_seq_fault;
  wire [RAILS-1:0]             bvr_seq_fault_evt;
  wire [RAILS-1:0]             bvr_seq_preset;
  wire [RAILS*BVR_DUTY_W-1:0]  bvr_seq_preset_duty;

  // Dead-time store
  wire [47:0]                  bvr_opt_dt_lh;
  wire [47:0]                  bvr_opt_dt_hl;
  wire [47:0]                  bvr_opt_floor_lh;
  wire [47:0]                  bvr_opt_floor_hl;
  wire [RAILS*2-1:0]           bvr_opt_band;
  wire [RAILS-1:0]             bvr_opt_shoot_fault;

  // Register outputs
  wire [RAILS-1:0]             bvr_regs_rail_en;
  wire [7:0]                   bvr_regs_min_pulse;
  wire [7:0]                   bvr_regs_err_adv;
  wire [7:0]                   bvr_regs_iph_lead;
  wire [BVR_DUTY_W-1:0]        bvr_regs_umin;
  wire [BVR_DUTY_W-1:0]        bvr_regs_umax;
  wire [RAILS*BVR_COEFS*BVR_COEF_W-1:0] bvr_regs_coef;
  wire [RAILS*BVR_SHIFT_W-1:0] bvr_regs_shift;
  wire [RAILS-1:0]             bvr_regs_commit;
  wire [9:0]                   bvr_regs_oc_limit;
  wire [3:0]                   bvr_regs_oc_persist;
  wire [7:0]                   bvr_regs_ov_thr;
  wire [7:0]                   bvr_regs_uv_thr;
  wire [7:0]                   bvr_regs_uv_count;
  wire [3:0]                   bvr_regs_share_shift;
  wire [3:0]                   bvr_regs_share_pshift;
  wire [9:0]                   bvr_regs_trim_limit;
  wire [7:0]                   bvr_regs_backoff;
  wire [15:0]                  bvr_regs_err_frozen;
  wire [2:0]                   bvr_regs_err_soft_shift;
  wire [119:0]                 bvr_regs_fe_min;
  wire [119:0]                 bvr_regs_fe_max;
  wire [9:0]                   bvr_regs_fe_med;
  wire [79:0]                  bvr_regs_fe_stuck;
  wire [79:0]                  bvr_regs_fe_stale;
  wire                         bvr_regs_cnt_clr;
  wire [RAILS*BVR_VSET_W-1:0]  bvr_regs_vset;
  wire [RAILS*8-1:0]           bvr_regs_slew;
  wire [RAILS*BVR_NACT_W-1:0]  bvr_regs_force_n;
  wire [RAILS-1:0]             bvr_regs_auto_shed;
  wire [RAILS*8-1:0]           bvr_regs_dwell;
  wire [RAILS*10-1:0]          bvr_regs_add_thr;
  wire [RAILS*10-1:0]          bvr_regs_shed_thr;
  wire [RAILS*8-1:0]           bvr_regs_err_band;
  wire [RAILS*BVR_FAULTS-1:0]  bvr_regs_fault_clr;
  wire [5:0]                   bvr_regs_dt_wr;
  wire [47:0]                  bvr_regs_dt_lh;
  wire [47:0]                  bvr_regs_dt_hl;
  wire [5:0]                   bvr_regs_floor_wr;
  wire [47:0]                  bvr_regs_floor_lh;
  wire [47:0]                  bvr_regs_floor_hl;
  wire [RAILS*BVR_BANDS*16-1:0] bvr_regs_table;
  wire [RAILS*3*BVR_IRAIL_W-1:0] bvr_regs_band_thr;
  wire [RAILS*BVR_IRAIL_W-1:0] bvr_regs_band_hyst;

  // Input power estimator
  wire                         bvr_pe_win_start;
  wire                         bvr_pe_apply_b;
  wire                         bvr_pe_apply_a;
  wire                         bvr_pe_busy;
  wire                         bvr_pe_flag;
  wire                         bvr_pe_win_done;
  wire                         bvr_pe_win_flag;
  wire                         bvr_pe_verdict_vld;
  wire [1:0]                   bvr_pe_verdict;
  wire                         bvr_pe_group_flag;
  wire [23:0]                  bvr_pe_dp;
  wire [23:0]                  bvr_pe_z;
  wire [45:0]                  bvr_pe_var;
  wire                         bvr_pe_lead;
  wire                         bvr_pe_group_begin;
  wire                         bvr_pe_order;
  wire                         bvr_pe_pair_done;
  wire [28:0]                  bvr_pe_sum;
  wire [4:0]                   bvr_pe_pool_n;
  wire [4:0]                   bvr_pe_groups;
  wire [31:0]                  bvr_pe_contrast;
  wire                         bvr_pe_pair_flag;
  wire [63:0]                  bvr_pe_offs;
  wire [31:0]                  bvr_pe_pair_c;
  wire [31:0]                  bvr_pe_pair_o;
  wire [45:0]                  bvr_pe_var_d;
  wire [23:0]                  bvr_pe_d;

  // Optimizer
  wire                         bvr_opt_group_start;
  wire                         bvr_opt_group_order;
  wire                         bvr_opt_group_first;
  wire                         bvr_opt_group_abort;
  wire                         bvr_opt_group_rail;
  wire                         bvr_opt_group_type;
  wire [11:0]                  bvr_opt_group_delta;
  wire [RAILS-1:0]             bvr_opt_converged;
  wire [RAILS-1:0]             bvr_opt_trim_settled;
  wire [RAILS-1:0]             bvr_opt_stalled;
  wire [15:0]                  bvr_opt_decisions;
  wire [15:0]                  bvr_opt_drops;
  wire [17:0]                  bvr_opt_learn;
  wire [4:0]                   bvr_opt_group;
  wire [7:0]                   bvr_opt_step;

  // Estimator and optimizer configuration
  wire                         bvr_regs_opt_en;
  wire [15:0]                  bvr_regs_opt_settle;
  wire [7:0]                   bvr_regs_opt_step;
  wire [7:0]                   bvr_regs_opt_step_max;
  wire [7:0]                   bvr_regs_opt_conv;
  wire [4:0]                   bvr_regs_learn_sel;
  wire [4:0]                   bvr_regs_pe_win;
  wire [7:0]                   bvr_regs_pe_settle;
  wire [3:0]                   bvr_regs_pe_var_shift;
  wire [7:0]                   bvr_regs_pe_k;
  wire [31:0]                  bvr_regs_pe_var_init;
  wire                         bvr_regs_pe_var_load;
  wire [15:0]                  bvr_regs_pe_rej_limit;
  wire [9:0]                   bvr_regs_pe_load_delta;
  wire [15:0]                  bvr_regs_pe_contrast;
  wire [3:0]                   bvr_regs_opt_pairs;
  wire [3:0]                   bvr_regs_opt_pairs_max;
  wire [7:0]                   bvr_regs_opt_trim_step_max;
  wire [3:0]                   bvr_regs_opt_reruns;
  wire [15:0]                  bvr_regs_pe_pair_limit;
  wire [3:0]                   bvr_regs_pe_offs_shift;

  // ---------------------------------------------------------------------------
  // Port outputs
  // ---------------------------------------------------------------------------
  assign bvr_err_req_o   = bvr_dpwm_err_req;
  assign bvr_iph_req_o   = bvr_dpwm_iph_req;
  assign bvr_vin_req_o   = bvr_dpwm_vi_req;
  assign bvr_iin_req_o   = bvr_dpwm_vi_req;
  assign bvr_vset_code_o = bvr_seq_vset;

  // ---------------------------------------------------------------------------
  // Sample front end
  // ---------------------------------------------------------------------------
  bvr_frontend #(
      .RAILS (RAILS)
  ) u_frontend (
      .clk                  (clk),
      .rst_n                (bvr_rst_n),
      .bvr_err_vld_i        (bvr_err_vld_i),
      .bvr_err_data_i       (bvr_err_data_i),
      .bvr_iph_vld_i        (bvr_iph_vld_i),
      .bvr_iph_data_i       (bvr_iph_data_i),
      .bvr_vin_vld_i        (bvr_vin_vld_i),
      .bvr_vin_data_i       (bvr_vin_data_i),
      .bvr_iin_vld_i        (bvr_iin_vld_i),
      .bvr_iin_data_i       (bvr_iin_data_i),
      .bvr_dpwm_err_req_i   (bvr_dpwm_err_req),
      .bvr_dpwm_iph_req_i   (bvr_dpwm_iph_req),
      .bvr_dpwm_iph_pre_i   (bvr_dpwm_iph_pre),
      .bvr_dpwm_vi_req_i    (bvr_dpwm_vi_req),
      .bvr_seq_nactive_i    (bvr_seq_nactive),
      .bvr_seq_run_i        (bvr_seq_run),
      .bvr_seq_state_i      (bvr_seq_state),
      .bvr_pe_win_start_i   (bvr_pe_win_start),
      .bvr_regs_err_soft_shift_i(bvr_regs_err_soft_shift),
      .bvr_regs_fe_min_i    (bvr_regs_fe_min),
      .bvr_regs_fe_max_i    (bvr_regs_fe_max),
      .bvr_regs_fe_med_i    (bvr_regs_fe_med),
      .bvr_regs_fe_stuck_i  (bvr_regs_fe_stuck),
      .bvr_regs_fe_stale_i  (bvr_regs_fe_stale),
      .bvr_regs_cnt_clr_i   (bvr_regs_cnt_clr),
      .bvr_fe_err_vld_o     (bvr_fe_err_vld),
      .bvr_fe_err_o         (bvr_fe_err),
      .bvr_fe_verr_o        (bvr_fe_verr),
      .bvr_fe_iph_raw_vld_o (bvr_fe_iph_raw_vld),
      .bvr_fe_iph_raw_o     (bvr_fe_iph_raw),
      .bvr_fe_iph_raw_pre_o (bvr_fe_iph_raw_pre),
      .bvr_fe_iph_vld_o     (bvr_fe_iph_vld),
      .bvr_fe_iph_o         (bvr_fe_iph),
      .bvr_fe_iph_pre_o     (bvr_fe_iph_pre),
      .bvr_fe_vi_vld_o      (bvr_fe_vi_vld),
      .bvr_fe_vin_o         (bvr_fe_vin),
      .bvr_fe_iin_o         (bvr_fe_iin),
      .bvr_fe_win_rej_o     (bvr_fe_win_rej),
      .bvr_fe_rej_cnt_o     (bvr_fe_rej_cnt),
      .bvr_fe_err_stale_o   (bvr_fe_err_stale),
      .bvr_fe_rej_evt_o     (bvr_fe_rej_evt)
  );

  // ---------------------------------------------------------------------------
  // Compensator
  // ---------------------------------------------------------------------------
  bvr_comp #(
      .RAILS (RAILS)
  ) u_comp (
      .clk                  (clk),
      .rst_n                (bvr_rst_n),
      .bvr_fe_err_vld_i     (bvr_fe_err_vld),
      .bvr_fe_err_i         (bvr_fe_err),
      .bvr_seq_run_i        (bvr_seq_run),
      .bvr_seq_preset_i     (bvr_seq_preset),
      .bvr_seq_preset_duty_i(bvr_seq_preset_duty),
      .bvr_regs_coef_i      (bvr_regs_coef),
      .bvr_regs_shift_i     (bvr_regs_shift),
      .bvr_regs_commit_i    (bvr_regs_commit),
      .bvr_regs_umin_i      (bvr_regs_umin),
      .bvr_regs_umax_i      (bvr_regs_umax),
      .bvr_comp_commit_done_o(bvr_comp_commit_done),
      .bvr_comp_duty_o      (bvr_comp_duty),
      .bvr_comp_duty_vld_o  (bvr_comp_duty_vld)
  );

  // ---------------------------------------------------------------------------
  // Hybrid DPWM
  // ---------------------------------------------------------------------------
  bvr_dpwm #(
      .RAILS (RAILS)
  ) u_dpwm (
      .clk                  (clk),
      .rst_n                (bvr_rst_n),
      .bvr_comp_duty_i      (bvr_comp_duty),
      .bvr_prot_trim_i      (bvr_prot_trim),
      .bvr_opt_dt_lh_i      (bvr_opt_dt_lh),
      .bvr_opt_dt_hl_i      (bvr_opt_dt_hl),
      .bvr_opt_floor_lh_i   (bvr_opt_floor_lh),
      .bvr_opt_floor_hl_i   (bvr_opt_floor_hl),
      .bvr_seq_phase_on_i   (bvr_seq_phase_on),
      .bvr_seq_all_off_i    (bvr_seq_all_off),
      .bvr_seq_crowbar_i    (bvr_seq_crowbar),
      .bvr_prot_oc_cut_i    (bvr_prot_oc_cut),
      .bvr_regs_min_pulse_i (bvr_regs_min_pulse),
      .bvr_regs_err_adv_i   (bvr_regs_err_adv),
      .bvr_regs_iph_lead_i  (bvr_regs_iph_lead),
      .bvr_dpwm_period_o    (bvr_dpwm_period),
      .bvr_dpwm_cnt_o       (bvr_dpwm_cnt),
      .bvr_dpwm_gate_hs_o   (bvr_gate_hs_o),
      .bvr_dpwm_gate_ls_o   (bvr_gate_ls_o),
      .bvr_dpwm_fine_hs_o   (bvr_fine_hs_o),
      .bvr_dpwm_fine_ls_o   (bvr_fine_ls_o),
      .bvr_dpwm_err_req_o   (bvr_dpwm_err_req),
      .bvr_dpwm_iph_req_o   (bvr_dpwm_iph_req),
      .bvr_dpwm_iph_pre_o   (bvr_dpwm_iph_pre),
      .bvr_dpwm_vi_req_o    (bvr_dpwm_vi_req),
      .bvr_dpwm_start_o     (bvr_dpwm_start),
      .bvr_dpwm_latch_o     (bvr_dpwm_latch),
      .bvr_dpwm_state_o     (bvr_dpwm_state)
  );

  // ---------------------------------------------------------------------------
  // Balance and protection
  // ---------------------------------------------------------------------------
  bvr_protect #(
      .RAILS (RAILS)
  ) u_protect (
      .clk                    (clk),
      .rst_n                  (bvr_rst_n),
      .bvr_fe_iph_raw_vld_i   (bvr_fe_iph_raw_vld),
      .bvr_fe_iph_raw_i       (bvr_fe_iph_raw),
      .bvr_fe_iph_raw_pre_i   (bvr_fe_iph_raw_pre),
      .bvr_fe_iph_vld_i       (bvr_fe_iph_vld),
      .bvr_fe_iph_i           (bvr_fe_iph),
      .bvr_fe_iph_pre_i       (bvr_fe_iph_pre),
      .bvr_fe_err_vld_i       (bvr_fe_err_vld),
      .bvr_fe_verr_i          (bvr_fe_verr),
      .bvr_sync_stage_fault_i (bvr_sync_stage_fault),
      .bvr_sync_shoot_i       (bvr_sync_shoot),
      .bvr_seq_phase_on_i     (bvr_seq_phase_on),
      .bvr_seq_nactive_i      (bvr_seq_nactive),
      .bvr_seq_state_i        (bvr_seq_state),
      .bvr_dpwm_period_i      (bvr_dpwm_period),
      .bvr_regs_oc_limit_i    (bvr_regs_oc_limit),
      .bvr_regs_oc_persist_i  (bvr_regs_oc_persist),
      .bvr_regs_ov_thr_i      (bvr_regs_ov_thr),
      .bvr_regs_uv_thr_i      (bvr_regs_uv_thr),
      .bvr_regs_uv_count_i    (bvr_regs_uv_count),
      .bvr_regs_share_shift_i (bvr_regs_share_shift),
      .bvr_regs_share_pshift_i(bvr_regs_share_pshift),
      .bvr_regs_trim_limit_i  (bvr_regs_trim_limit),
      .bvr_regs_cnt_clr_i     (bvr_regs_cnt_clr),
      .bvr_prot_oc_cut_o      (bvr_prot_oc_cut),
      .bvr_prot_trim_o        (bvr_prot_trim),
      .bvr_prot_fault_o       (bvr_prot_fault),
      .bvr_prot_shoot_o       (bvr_prot_shoot),
      .bvr_prot_irail_o       (bvr_prot_irail),
      .bvr_prot_irail_vld_o   (bvr_prot_irail_vld),
      .bvr_prot_oc_cnt_o      (bvr_prot_oc_cnt),
      .bvr_prot_shoot_cnt_o   (bvr_prot_shoot_cnt),
      .bvr_prot_oc_evt_o      (bvr_prot_oc_evt)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  bvr_seq #(
      .RAILS (RAILS)
  ) u_seq (
      .clk                   (clk),
      .rst_n                 (bvr_rst_n),
      .bvr_sync_rail_en_i    (bvr_sync_rail_en),
      .bvr_regs_rail_en_i    (bvr_regs_rail_en),
      .bvr_regs_vset_i       (bvr_regs_vset),
      .bvr_regs_slew_i       (bvr_regs_slew),
      .bvr_regs_force_n_i    (bvr_regs_force_n),
      .bvr_regs_auto_shed_i  (bvr_regs_auto_shed),
      .bvr_regs_dwell_i      (bvr_regs_dwell),
      .bvr_regs_add_thr_i    (bvr_regs_add_thr),
      .bvr_regs_shed_thr_i   (bvr_regs_shed_thr),
      .bvr_regs_err_band_i   (bvr_regs_err_band),
      .bvr_regs_fault_clr_i  (bvr_regs_fault_clr),
      .bvr_prot_irail_i      (bvr_prot_irail),
      .bvr_prot_irail_vld_i  (bvr_prot_irail_vld),
      .bvr_fe_err_vld_i      (bvr_fe_err_vld),
      .bvr_fe_verr_i         (bvr_fe_verr),
      .bvr_prot_fault_i      (bvr_prot_fault),
      .bvr_fe_err_stale_i    (bvr_fe_err_stale),
      .bvr_comp_duty_i       (bvr_comp_duty),
      .bvr_regs_err_frozen_i (bvr_regs_err_frozen),
      .bvr_opt_shoot_fault_i (bvr_opt_shoot_fault),
      .bvr_dpwm_period_i     (bvr_dpwm_period),
      .bvr_fe_vi_vld_i       (bvr_fe_vi_vld),
      .bvr_fe_vin_i          (bvr_fe_vin),
      .bvr_opt_dt_lh_i       (bvr_opt_dt_lh),
      .bvr_seq_state_o       (bvr_seq_state),
      .bvr_seq_vset_o        (bvr_seq_vset),
      .bvr_seq_phase_on_o    (bvr_seq_phase_on),
      .bvr_seq_nactive_o     (bvr_seq_nactive),
      .bvr_seq_run_o         (bvr_seq_run),
      .bvr_seq_all_off_o     (bvr_seq_all_off),
      .bvr_seq_crowbar_o     (bvr_seq_crowbar),
      .bvr_seq_fault_o       (bvr_seq_fault),
      .bvr_seq_fault_evt_o   (bvr_seq_fault_evt),
      .bvr_seq_preset_o      (bvr_seq_preset),
      .bvr_seq_preset_duty_o (bvr_seq_preset_duty)
  );

  // ---------------------------------------------------------------------------
  // Dead-time store and optimizer
  // ---------------------------------------------------------------------------
  bvr_dtopt #(
      .RAILS (RAILS)
  ) u_dtopt (
      .clk                   (clk),
      .rst_n                 (bvr_rst_n),
      .bvr_dpwm_period_i     (bvr_dpwm_period),
      .bvr_regs_dt_wr_i      (bvr_regs_dt_wr),
      .bvr_regs_dt_lh_i      (bvr_regs_dt_lh),
      .bvr_regs_dt_hl_i      (bvr_regs_dt_hl),
      .bvr_regs_floor_wr_i   (bvr_regs_floor_wr),
      .bvr_regs_floor_lh_i   (bvr_regs_floor_lh),
      .bvr_regs_floor_hl_i   (bvr_regs_floor_hl),
      .bvr_regs_table_i      (bvr_regs_table),
      .bvr_regs_band_thr_i   (bvr_regs_band_thr),
      .bvr_regs_band_hyst_i  (bvr_regs_band_hyst),
      .bvr_regs_backoff_i    (bvr_regs_backoff),
      .bvr_prot_irail_i      (bvr_prot_irail),
      .bvr_prot_irail_vld_i  (bvr_prot_irail_vld),
      .bvr_prot_shoot_i      (bvr_prot_shoot),
      .bvr_dpwm_latch_i      (bvr_dpwm_latch),
      .bvr_dpwm_start_i      (bvr_dpwm_start),
      .bvr_seq_state_i       (bvr_seq_state),
      .bvr_seq_phase_on_i    (bvr_seq_phase_on),
      .bvr_regs_opt_en_i     (bvr_regs_opt_en),
      .bvr_regs_opt_settle_i (bvr_regs_opt_settle),
      .bvr_regs_opt_step_i   (bvr_regs_opt_step),
      .bvr_regs_opt_step_max_i(bvr_regs_opt_step_max),
      .bvr_regs_opt_trim_step_max_i(bvr_regs_opt_trim_step_max),
      .bvr_regs_opt_pairs_i  (bvr_regs_opt_pairs),
      .bvr_regs_opt_pairs_max_i(bvr_regs_opt_pairs_max),
      .bvr_regs_opt_reruns_i (bvr_regs_opt_reruns),
      .bvr_regs_opt_conv_i   (bvr_regs_opt_conv),
      .bvr_regs_learn_sel_i  (bvr_regs_learn_sel),
      .bvr_pe_busy_i         (bvr_pe_busy),
      .bvr_pe_apply_b_i      (bvr_pe_apply_b),
      .bvr_pe_apply_a_i      (bvr_pe_apply_a),
      .bvr_pe_flag_i         (bvr_pe_flag),
      .bvr_pe_win_done_i     (bvr_pe_win_done),
      .bvr_pe_win_flag_i     (bvr_pe_win_flag),
      .bvr_pe_verdict_vld_i  (bvr_pe_verdict_vld),
      .bvr_pe_group_flag_i   (bvr_pe_group_flag),
      .bvr_pe_pair_done_i    (bvr_pe_pair_done),
      .bvr_pe_verdict_i      (bvr_pe_verdict),
      .bvr_pe_pair_flag_i    (bvr_pe_pair_flag),
      .bvr_opt_dt_lh_o       (bvr_opt_dt_lh),
      .bvr_opt_dt_hl_o       (bvr_opt_dt_hl),
      .bvr_opt_floor_lh_o    (bvr_opt_floor_lh),
      .bvr_opt_floor_hl_o    (bvr_opt_floor_hl),
      .bvr_opt_band_o        (bvr_opt_band),
      .bvr_opt_shoot_fault_o (bvr_opt_shoot_fault),
      .bvr_opt_group_start_o (bvr_opt_group_start),
      .bvr_opt_group_order_o (bvr_opt_group_order),
      .bvr_opt_group_first_o (bvr_opt_group_first),
      .bvr_opt_group_abort_o (bvr_opt_group_abort),
      .bvr_opt_group_rail_o  (bvr_opt_group_rail),
      .bvr_opt_group_type_o  (bvr_opt_group_type),
      .bvr_opt_group_delta_o (bvr_opt_group_delta),
      .bvr_opt_converged_o   (bvr_opt_converged),
      .bvr_opt_trim_settled_o (bvr_opt_trim_settled),
      .bvr_opt_stalled_o     (bvr_opt_stalled),
      .bvr_opt_decisions_o   (bvr_opt_decisions),
      .bvr_opt_drops_o       (bvr_opt_drops),
      .bvr_opt_learn_o       (bvr_opt_learn),
      .bvr_opt_group_o       (bvr_opt_group),
      .bvr_opt_step_o        (bvr_opt_step)
  );

  // Observation net for the checkers and the reference model only
  wire unused_group_begin = bvr_pe_group_begin;

  // ---------------------------------------------------------------------------
  // Input power estimator
  // ---------------------------------------------------------------------------
  bvr_pwrest #(
      .RAILS (RAILS)
  ) u_pwrest (
      .clk                      (clk),
      .rst_n                    (bvr_rst_n),
      .bvr_dpwm_period_i        (bvr_dpwm_period),
      .bvr_fe_vi_vld_i          (bvr_fe_vi_vld),
      .bvr_fe_vin_i             (bvr_fe_vin),
      .bvr_fe_iin_i             (bvr_fe_iin),
      .bvr_fe_win_rej_i         (bvr_fe_win_rej),
      .bvr_prot_irail_i         (bvr_prot_irail),
      .bvr_prot_irail_vld_i     (bvr_prot_irail_vld),
      .bvr_fe_err_vld_i         (bvr_fe_err_vld),
      .bvr_fe_verr_i            (bvr_fe_verr),
      .bvr_seq_state_i          (bvr_seq_state),
      .bvr_seq_vset_i           (bvr_seq_vset),
      .bvr_seq_nactive_i        (bvr_seq_nactive),
      .bvr_opt_band_i           (bvr_opt_band),
      .bvr_prot_shoot_i         (bvr_prot_shoot),
      .bvr_regs_dt_wr_i         (bvr_regs_dt_wr),
      .bvr_regs_floor_wr_i      (bvr_regs_floor_wr),
      .bvr_opt_group_start_i    (bvr_opt_group_start),
      .bvr_opt_group_order_i    (bvr_opt_group_order),
      .bvr_opt_group_first_i    (bvr_opt_group_first),
      .bvr_opt_group_abort_i    (bvr_opt_group_abort),
      .bvr_opt_group_rail_i     (bvr_opt_group_rail),
      .bvr_opt_group_type_i     (bvr_opt_group_type),
      .bvr_opt_group_delta_i    (bvr_opt_group_delta),
      .bvr_regs_pe_win_i        (bvr_regs_pe_win),
      .bvr_regs_pe_settle_i     (bvr_regs_pe_settle),
      .bvr_regs_pe_var_shift_i  (bvr_regs_pe_var_shift),
      .bvr_regs_pe_k_i          (bvr_regs_pe_k),
      .bvr_regs_pe_var_init_i   (bvr_regs_pe_var_init),
      .bvr_regs_pe_var_load_i   (bvr_regs_pe_var_load),
      .bvr_regs_pe_rej_limit_i  (bvr_regs_pe_rej_limit),
      .bvr_regs_pe_load_delta_i (bvr_regs_pe_load_delta),
      .bvr_regs_pe_contrast_i   (bvr_regs_pe_contrast),
      .bvr_regs_pe_pair_limit_i (bvr_regs_pe_pair_limit),
      .bvr_regs_pe_offs_shift_i (bvr_regs_pe_offs_shift),
      .bvr_regs_opt_pairs_i     (bvr_regs_opt_pairs),
      .bvr_regs_err_band_i      (bvr_regs_err_band),
      .bvr_pe_win_start_o       (bvr_pe_win_start),
      .bvr_pe_lead_o            (bvr_pe_lead),
      .bvr_pe_group_begin_o     (bvr_pe_group_begin),
      .bvr_pe_order_o           (bvr_pe_order),
      .bvr_pe_apply_b_o         (bvr_pe_apply_b),
      .bvr_pe_apply_a_o         (bvr_pe_apply_a),
      .bvr_pe_busy_o            (bvr_pe_busy),
      .bvr_pe_flag_o            (bvr_pe_flag),
      .bvr_pe_win_done_o        (bvr_pe_win_done),
      .bvr_pe_win_flag_o        (bvr_pe_win_flag),
      .bvr_pe_verdict_vld_o     (bvr_pe_verdict_vld),
      .bvr_pe_verdict_o         (bvr_pe_verdict),
      .bvr_pe_group_flag_o      (bvr_pe_group_flag),
      .bvr_pe_pair_done_o       (bvr_pe_pair_done),
      .bvr_pe_pair_flag_o       (bvr_pe_pair_flag),
      .bvr_pe_dp_o              (bvr_pe_dp),
      .bvr_pe_z_o               (bvr_pe_z),
      .bvr_pe_sum_o             (bvr_pe_sum),
      .bvr_pe_pool_n_o          (bvr_pe_pool_n),
      .bvr_pe_groups_o          (bvr_pe_groups),
      .bvr_pe_contrast_o        (bvr_pe_contrast),
      .bvr_pe_var_o             (bvr_pe_var),
      .bvr_pe_var_d_o           (bvr_pe_var_d),
      .bvr_pe_d_o               (bvr_pe_d),
      .bvr_pe_offs_o            (bvr_pe_offs),
      .bvr_pe_pair_c_o          (bvr_pe_pair_c),
      .bvr_pe_pair_o_o          (bvr_pe_pair_o)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  bvr_regs #(
      .RAILS (RAILS)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (bvr_rst_n),
      .bvr_psel_i             (bvr_psel_i),
      .bvr_penable_i          (bvr_penable_i),
      .bvr_pwrite_i           (bvr_pwrite_i),
      .bvr_paddr_i            (bvr_paddr_i),
      .bvr_pwdata_i           (bvr_pwdata_i),
      .bvr_pstrb_i            (bvr_pstrb_i),
      .bvr_pprot_i            (bvr_pprot_i),
      .bvr_prdata_o           (bvr_prdata_o),
      .bvr_pready_o           (bvr_pready_o),
      .bvr_pslverr_o          (bvr_pslverr_o),
      .bvr_irq_o              (bvr_irq_o),
      .bvr_dpwm_period_i      (bvr_dpwm_period),
      .bvr_seq_state_i        (bvr_seq_state),
      .bvr_seq_nactive_i      (bvr_seq_nactive),
      .bvr_seq_fault_i        (bvr_seq_fault),
      .bvr_seq_fault_evt_i    (bvr_seq_fault_evt),
      .bvr_comp_commit_done_i (bvr_comp_commit_done),
      .bvr_comp_duty_i        (bvr_comp_duty),
      .bvr_prot_irail_i       (bvr_prot_irail),
      .bvr_prot_oc_cnt_i      (bvr_prot_oc_cnt),
      .bvr_prot_shoot_cnt_i   (bvr_prot_shoot_cnt),
      .bvr_prot_oc_evt_i      (bvr_prot_oc_evt),
      .bvr_prot_shoot_i       (bvr_prot_shoot),
      .bvr_opt_dt_lh_i        (bvr_opt_dt_lh),
      .bvr_opt_dt_hl_i        (bvr_opt_dt_hl),
      .bvr_opt_floor_lh_i     (bvr_opt_floor_lh),
      .bvr_opt_floor_hl_i     (bvr_opt_floor_hl),
      .bvr_opt_band_i         (bvr_opt_band),
      .bvr_fe_rej_cnt_i       (bvr_fe_rej_cnt),
      .bvr_fe_rej_evt_i       (bvr_fe_rej_evt),
      .bvr_pe_dp_i            (bvr_pe_dp),
      .bvr_pe_z_i             (bvr_pe_z),
      .bvr_pe_var_i           (bvr_pe_var),
      .bvr_pe_verdict_vld_i   (bvr_pe_verdict_vld),
      .bvr_pe_verdict_i       (bvr_pe_verdict),
      .bvr_pe_group_flag_i    (bvr_pe_group_flag),
      .bvr_pe_busy_i          (bvr_pe_busy),
      .bvr_pe_flag_i          (bvr_pe_flag),
      .bvr_pe_pair_done_i     (bvr_pe_pair_done),
      .bvr_pe_pair_flag_i     (bvr_pe_pair_flag),
      .bvr_pe_order_i         (bvr_pe_order),
      .bvr_pe_lead_i          (bvr_pe_lead),
      .bvr_pe_pool_n_i        (bvr_pe_pool_n),
      .bvr_pe_groups_i        (bvr_pe_groups),
      .bvr_pe_sum_i           (bvr_pe_sum),
      .bvr_pe_contrast_i      (bvr_pe_contrast),
      .bvr_pe_offs_i          (bvr_pe_offs),
      .bvr_pe_pair_c_i        (bvr_pe_pair_c),
      .bvr_pe_pair_o_i        (bvr_pe_pair_o),
      .bvr_pe_var_d_i         (bvr_pe_var_d),
      .bvr_pe_d_i             (bvr_pe_d),
      .bvr_opt_converged_i    (bvr_opt_converged),
      .bvr_opt_trim_settled_i (bvr_opt_trim_settled),
      .bvr_opt_stalled_i      (bvr_opt_stalled),
      .bvr_opt_decisions_i    (bvr_opt_decisions),
      .bvr_opt_drops_i        (bvr_opt_drops),
      .bvr_opt_learn_i        (bvr_opt_learn),
      .bvr_opt_group_i        (bvr_opt_group),
      .bvr_opt_step_i         (bvr_opt_step),
      .bvr_dpwm_state_i       (bvr_dpwm_state),
      .bvr_regs_rail_en_o     (bvr_regs_rail_en),
      .bvr_regs_min_pulse_o   (bvr_regs_min_pulse),
      .bvr_regs_err_adv_o     (bvr_regs_err_adv),
      .bvr_regs_iph_lead_o    (bvr_regs_iph_lead),
      .bvr_regs_umin_o        (bvr_regs_umin),
      .bvr_regs_umax_o        (bvr_regs_umax),
      .bvr_regs_coef_o        (bvr_regs_coef),
      .bvr_regs_shift_o       (bvr_regs_shift),
      .bvr_regs_commit_o      (bvr_regs_commit),
      .bvr_regs_oc_limit_o    (bvr_regs_oc_limit),
      .bvr_regs_oc_persist_o  (bvr_regs_oc_persist),
      .bvr_regs_ov_thr_o      (bvr_regs_ov_thr),
      .bvr_regs_uv_thr_o      (bvr_regs_uv_thr),
      .bvr_regs_uv_count_o    (bvr_regs_uv_count),
      .bvr_regs_share_shift_o (bvr_regs_share_shift),
      .bvr_regs_share_pshift_o(bvr_regs_share_pshift),
      .bvr_regs_trim_limit_o  (bvr_regs_trim_limit),
      .bvr_regs_backoff_o     (bvr_regs_backoff),
      .bvr_regs_err_frozen_o  (bvr_regs_err_frozen),
      .bvr_regs_err_soft_shift_o(bvr_regs_err_soft_shift),
      .bvr_regs_fe_min_o      (bvr_regs_fe_min),
      .bvr_regs_fe_max_o      (bvr_regs_fe_max),
      .bvr_regs_fe_med_o      (bvr_regs_fe_med),
      .bvr_regs_fe_stuck_o    (bvr_regs_fe_stuck),
      .bvr_regs_fe_stale_o    (bvr_regs_fe_stale),
      .bvr_regs_cnt_clr_o     (bvr_regs_cnt_clr),
      .bvr_regs_vset_o        (bvr_regs_vset),
      .bvr_regs_slew_o        (bvr_regs_slew),
      .bvr_regs_force_n_o     (bvr_regs_force_n),
      .bvr_regs_auto_shed_o   (bvr_regs_auto_shed),
      .bvr_regs_dwell_o       (bvr_regs_dwell),
      .bvr_regs_add_thr_o     (bvr_regs_add_thr),
      .bvr_regs_shed_thr_o    (bvr_regs_shed_thr),
      .bvr_regs_err_band_o    (bvr_regs_err_band),
      .bvr_regs_fault_clr_o   (bvr_regs_fault_clr),
      .bvr_regs_dt_wr_o       (bvr_regs_dt_wr),
      .bvr_regs_dt_lh_o       (bvr_regs_dt_lh),
      .bvr_regs_dt_hl_o       (bvr_regs_dt_hl),
      .bvr_regs_floor_wr_o    (bvr_regs_floor_wr),
      .bvr_regs_floor_lh_o    (bvr_regs_floor_lh),
      .bvr_regs_floor_hl_o    (bvr_regs_floor_hl),
      .bvr_regs_table_o       (bvr_regs_table),
      .bvr_regs_band_thr_o    (bvr_regs_band_thr),
      .bvr_regs_band_hyst_o   (bvr_regs_band_hyst),
      .bvr_regs_opt_en_o      (bvr_regs_opt_en),
      .bvr_regs_opt_settle_o  (bvr_regs_opt_settle),
      .bvr_regs_opt_step_o    (bvr_regs_opt_step),
      .bvr_regs_opt_step_max_o(bvr_regs_opt_step_max),
      .bvr_regs_opt_conv_o    (bvr_regs_opt_conv),
      .bvr_regs_learn_sel_o   (bvr_regs_learn_sel),
      .bvr_regs_pe_win_o      (bvr_regs_pe_win),
      .bvr_regs_pe_settle_o   (bvr_regs_pe_settle),
      .bvr_regs_pe_var_shift_o(bvr_regs_pe_var_shift),
      .bvr_regs_pe_k_o        (bvr_regs_pe_k),
      .bvr_regs_pe_var_init_o (bvr_regs_pe_var_init),
      .bvr_regs_pe_var_load_o (bvr_regs_pe_var_load),
      .bvr_regs_pe_rej_limit_o(bvr_regs_pe_rej_limit),
      .bvr_regs_pe_load_delta_o(bvr_regs_pe_load_delta),
      .bvr_regs_pe_contrast_o (bvr_regs_pe_contrast),
      .bvr_regs_opt_pairs_o   (bvr_regs_opt_pairs),
      .bvr_regs_opt_pairs_max_o(bvr_regs_opt_pairs_max),
      .bvr_regs_opt_trim_step_max_o(bvr_regs_opt_trim_step_max),
      .bvr_regs_opt_reruns_o  (bvr_regs_opt_reruns),
      .bvr_regs_pe_pair_limit_o(bvr_regs_pe_pair_limit),
      .bvr_regs_pe_offs_shift_o(bvr_regs_pe_offs_shift)
  );

endmodule
