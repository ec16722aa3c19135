// =============================================================================
// bvr_regs.v : APB4 register block, shadow and live copies
// =============================================================================

module bvr_regs #(
    parameter integer RAILS = 1
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire        bvr_psel_i,
    input  wire        bvr_penable_i,
    input  wire        bvr_pwrite_i,
    input  wire [11:0] bvr_paddr_i,
    input  wire [31:0] bvr_pwdata_i,
    input  wire [ 3:0] bvr_pstrb_i,
    input  wire [ 2:0] bvr_pprot_i,
    output wire [31:0] bvr_prdata_o,
    output wire        bvr_pready_o,
    output wire        bvr_pslverr_o,
    output wire        bvr_irq_o,

    // Status from the units
    input wire                bvr_dpwm_period_i,
    input wire [ RAILS*2-1:0] bvr_seq_state_i,
    input wire [ RAILS*3-1:0] bvr_seq_nactive_i,
    input wire [ RAILS*8-1:0] bvr_seq_fault_i,
    input wire [   RAILS-1:0] bvr_seq_fault_evt_i,
    input wire [   RAILS-1:0] bvr_comp_commit_done_i,
    input wire [RAILS*14-1:0] bvr_comp_duty_i,
    input wire [RAILS*13-1:0] bvr_prot_irail_i,
    input wire [        15:0] bvr_prot_oc_cnt_i,
    input wire [        95:0] bvr_prot_shoot_cnt_i,
    input wire                bvr_prot_oc_evt_i,
    input wire [         5:0] bvr_prot_shoot_i,
    input wire [        47:0] bvr_opt_dt_lh_i,
    input wire [        47:0] bvr_opt_dt_hl_i,
    input wire [        47:0] bvr_opt_floor_lh_i,
    input wire [        47:0] bvr_opt_floor_hl_i,
    input wire [ RAILS*2-1:0] bvr_opt_band_i,
    input wire [       159:0] bvr_fe_rej_cnt_i,
    input wire                bvr_fe_rej_evt_i,

    // Estimator and optimizer status
    input wire [     23:0] bvr_pe_dp_i,
    input wire [     23:0] bvr_pe_z_i,
    input wire [     45:0] bvr_pe_var_i,
    input wire             bvr_pe_verdict_vld_i,
    input wire [      1:0] bvr_pe_verdict_i,
    input wire             bvr_pe_group_flag_i,
    input wire             bvr_pe_busy_i,
    input wire             bvr_pe_flag_i,
    input wire             bvr_pe_pair_done_i,
    input wire             bvr_pe_order_i,
    input wire             bvr_pe_lead_i,
    input wire [      4:0] bvr_pe_pool_n_i,
    input wire [      4:0] bvr_pe_groups_i,
    input wire [     28:0] bvr_pe_sum_i,
    input wire [     31:0] bvr_pe_contrast_i,
    input wire             bvr_pe_pair_flag_i,
    input wire [     63:0] bvr_pe_offs_i,
    input wire [     31:0] bvr_pe_pair_c_i,
    input wire [     31:0] bvr_pe_pair_o_i,
    input wire [     45:0] bvr_pe_var_d_i,
    input wire [     23:0] bvr_pe_d_i,
    input wire [RAILS-1:0] bvr_opt_converged_i,
    input wire [RAILS-1:0] bvr_opt_trim_settled_i,
    input wire [RAILS-1:0] bvr_opt_stalled_i,
    input wire [     15:0] bvr_opt_decisions_i,
    input wire [     15:0] bvr_opt_drops_i,
    input wire [     17:0] bvr_opt_learn_i,
    input wire [      4:0] bvr_opt_group_i,
    input wire [      7:0] bvr_opt_step_i,
    input wire [     17:0] bvr_dpwm_state_i,

    // Live configuration
    output wire [   RAILS-1:0] bvr_regs_rail_en_o,
    output wire [         7:0] bvr_regs_min_pulse_o,
    output wire [         7:0] bvr_regs_err_adv_o,
    output wire [         7:0] bvr_regs_iph_lead_o,
    output wire [        13:0] bvr_regs_umin_o,
    output wire [        13:0] bvr_regs_umax_o,
    output wire [RAILS*96-1:0] bvr_regs_coef_o,
    output wire [ RAILS*5-1:0] bvr_regs_shift_o,
    output wire [   RAILS-1:0] bvr_regs_commit_o,
    output wire [         9:0] bvr_regs_oc_limit_o,
    output wire [         3:0] bvr_regs_oc_persist_o,
    output wire [         7:0] bvr_regs_ov_thr_o,
    output wire [         7:0] bvr_regs_uv_thr_o,
    output wire [         7:0] bvr_regs_uv_count_o,
    output wire [         3:0] bvr_regs_share_shift_o,
    output wire [         3:0] bvr_regs_share_pshift_o,
    output wire [         9:0] bvr_regs_trim_limit_o,
    output wire [         7:0] bvr_regs_backoff_o,
    output wire [        15:0] bvr_regs_err_frozen_o,
    output wire [         2:0] bvr_regs_err_soft_shift_o,
    output wire [       119:0] bvr_regs_fe_min_o,
    output wire [       119:0] bvr_regs_fe_max_o,
    output wire [         9:0] bvr_regs_fe_med_o,
    output wire [        79:0] bvr_regs_fe_stuck_o,
    output wire [        79:0] bvr_regs_fe_stale_o,
    output wire                bvr_regs_cnt_clr_o,
    output wire [RAILS*10-1:0] bvr_regs_vset_o,
    output wire [ RAILS*8-1:0] bvr_regs_slew_o,
    output wire [ RAILS*3-1:0] bvr_regs_force_n_o,
    output wire [   RAILS-1:0] bvr_regs_auto_shed_o,
    output wire [ RAILS*8-1:0] bvr_regs_dwell_o,
    output wire [RAILS*10-1:0] bvr_regs_add_thr_o,
    output wire [RAILS*10-1:0] bvr_regs_shed_thr_o,
    output wire [ RAILS*8-1:0] bvr_regs_err_band_o,
    output wire [ RAILS*8-1:0] bvr_regs_fault_clr_o,
    output wire [         5:0] bvr_regs_dt_wr_o,
    output wire [        47:0] bvr_regs_dt_lh_o,
    output wire [        47:0] bvr_regs_dt_hl_o,
    output wire [         5:0] bvr_regs_floor_wr_o,
    output wire [        47:0] bvr_regs_floor_lh_o,
    output wire [        47:0] bvr_regs_floor_hl_o,
    output wire [RAILS*64-1:0] bvr_regs_table_o,
    output wire [RAILS*39-1:0] bvr_regs_band_thr_o,
    output wire [RAILS*13-1:0] bvr_regs_band_hyst_o,

    // Estimator and optimizer configuration
    output wire        bvr_regs_opt_en_o,
    output wire [15:0] bvr_regs_opt_settle_o,
    output wire [ 7:0] bvr_regs_opt_step_o,
    output wire [ 7:0] bvr_regs_opt_step_max_o,
    output wire [ 7:0] bvr_regs_opt_conv_o,
    output wire [ 4:0] bvr_regs_learn_sel_o,
    output wire [ 4:0] bvr_regs_pe_win_o,
    output wire [ 7:0] bvr_regs_pe_settle_o,
    output wire [ 3:0] bvr_regs_pe_var_shift_o,
    output wire [ 7:0] bvr_regs_pe_k_o,
    output wire [31:0] bvr_regs_pe_var_init_o,
    output wire        bvr_regs_pe_var_load_o,
    output wire [15:0] bvr_regs_pe_rej_limit_o,
    output wire [ 9:0] bvr_regs_pe_load_delta_o,
    output wire [15:0] bvr_regs_pe_contrast_o,
    output wire [ 3:0] bvr_regs_opt_pairs_o,
    output wire [ 3:0] bvr_regs_opt_pairs_max_o,
    output wire [ 7:0] bvr_regs_opt_trim_step_max_o,
    output wire [ 3:0] bvr_regs_opt_reruns_o,
    output wire [15:0] bvr_regs_pe_pair_limit_o,
    output wire [ 3:0] bvr_regs_pe_offs_shift_o
);


  `include "bvr_defs.vh"
  `include "bvr_regmap.vh"

  localparam integer GLOBALS = BVR_GLOBALS;
  localparam integer RAIL_SELS = BVR_RAIL_WORDS;
  localparam integer FE_CHANNELS = BVR_FE_CHANNELS;

  // ===========================================================================
  // Nets between the parts
  // ===========================================================================
  wire                       apb_write;
  wire                       clear_write;
  wire [                7:0] clear_data;
  wire [               31:0] strobe_mask;
  wire [     GLOBALS*32-1:0] global_shadow;
  wire [     GLOBALS*32-1:0] global_live;
  wire [ FE_CHANNELS*32-1:0] fe_range_shadow;
  wire [ FE_CHANNELS*32-1:0] fe_range_live;
  wire [ FE_CHANNELS*32-1:0] fe_chan_shadow;
  wire [ FE_CHANNELS*32-1:0] fe_chan_live;
  wire [  BVR_PHASES*32-1:0] dt_cmd_shadow;
  wire [  BVR_PHASES*32-1:0] floor_shadow;
  wire [RAILS*RAIL_SELS-1:0] rail_hit;
  wire [          RAILS-1:0] rail_read_only_hit;
  wire [       RAILS*32-1:0] rail_read_word;
  wire [          RAILS-1:0] rail_boundary_write;
  wire [               31:0] status_word;
  wire [      BVR_IRQ_W-1:0] irq_status;
  wire [      BVR_IRQ_W-1:0] irq_enable;
  wire [          RAILS-1:0] commit_read;
  wire [               31:0] pe_status_word;
  wire [BVR_LEARN_SEL_W-1:0] learn_sel;
  wire                       update_pending;

  wire [        GLOBALS-1:0] wsel_global;
  wire [    FE_CHANNELS-1:0] wsel_fe_range;
  wire [    FE_CHANNELS-1:0] wsel_fe_chan;
  wire [RAILS*RAIL_SELS-1:0] wsel_rail;
  wire [     BVR_PHASES-1:0] wsel_dt_cmd;
  wire [     BVR_PHASES-1:0] wsel_floor;
  wire [          RAILS-1:0] wsel_fault;
  wire                       wsel_irq_status;
  wire                       wsel_irq_enable;
  wire                       wsel_commit;
  wire                       wsel_cnt_clear;
  wire                       wsel_learn_sel;

  // ===========================================================================
  // APB slave and decode
  // ===========================================================================
  bvr_regs_apb #(
      .RAILS      (RAILS),
      .GLOBALS    (GLOBALS),
      .RAIL_SELS  (RAIL_SELS),
      .FE_CHANNELS(FE_CHANNELS)
  ) u_apb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bvr_psel_i            (bvr_psel_i),
      .bvr_penable_i         (bvr_penable_i),
      .bvr_pwrite_i          (bvr_pwrite_i),
      .bvr_paddr_i           (bvr_paddr_i),
      .bvr_pstrb_i           (bvr_pstrb_i),
      .pwdata_low_i          (bvr_pwdata_i[7:0]),
      .bvr_prdata_o          (bvr_prdata_o),
      .bvr_pready_o          (bvr_pready_o),
      .bvr_pslverr_o         (bvr_pslverr_o),
      .write_o               (apb_write),
      .clear_write_o         (clear_write),
      .clear_data_o          (clear_data),
      .strobe_mask_o         (strobe_mask),
      .wsel_global_o         (wsel_global),
      .wsel_fe_range_o       (wsel_fe_range),
      .wsel_fe_chan_o        (wsel_fe_chan),
      .wsel_rail_o           (wsel_rail),
      .wsel_dt_cmd_o         (wsel_dt_cmd),
      .wsel_floor_o          (wsel_floor),
      .wsel_fault_o          (wsel_fault),
      .wsel_irq_status_o     (wsel_irq_status),
      .wsel_irq_enable_o     (wsel_irq_enable),
      .wsel_commit_o         (wsel_commit),
      .wsel_cnt_clear_o      (wsel_cnt_clear),
      .wsel_learn_sel_o      (wsel_learn_sel),
      .global_shadow_i       (global_shadow),
      .fe_range_shadow_i     (fe_range_shadow),
      .fe_chan_shadow_i      (fe_chan_shadow),
      .dt_cmd_shadow_i       (dt_cmd_shadow),
      .floor_shadow_i        (floor_shadow),
      .rail_hit_i            (rail_hit),
      .rail_read_only_hit_i  (rail_read_only_hit),
      .rail_read_word_i      (rail_read_word),
      .status_word_i         (status_word),
      .irq_status_i          (irq_status),
      .irq_enable_i          (irq_enable),
      .commit_read_i         (commit_read),
      .pe_status_word_i      (pe_status_word),
      .learn_sel_i           (learn_sel),
      .bvr_seq_fault_i       (bvr_seq_fault_i),
      .bvr_prot_oc_cnt_i     (bvr_prot_oc_cnt_i),
      .bvr_prot_shoot_cnt_i  (bvr_prot_shoot_cnt_i),
      .bvr_opt_dt_lh_i       (bvr_opt_dt_lh_i),
      .bvr_opt_dt_hl_i       (bvr_opt_dt_hl_i),
      .bvr_opt_floor_lh_i    (bvr_opt_floor_lh_i),
      .bvr_opt_floor_hl_i    (bvr_opt_floor_hl_i),
      .bvr_fe_rej_cnt_i      (bvr_fe_rej_cnt_i),
      .bvr_pe_dp_i           (bvr_pe_dp_i),
      .bvr_pe_z_i            (bvr_pe_z_i),
      .bvr_pe_var_i          (bvr_pe_var_i),
      .bvr_pe_sum_i          (bvr_pe_sum_i),
      .bvr_pe_contrast_i     (bvr_pe_contrast_i),
      .bvr_pe_offs_i         (bvr_pe_offs_i),
      .bvr_pe_pair_c_i       (bvr_pe_pair_c_i),
      .bvr_pe_pair_o_i       (bvr_pe_pair_o_i),
      .bvr_pe_var_d_i        (bvr_pe_var_d_i),
      .bvr_pe_d_i            (bvr_pe_d_i),
      .bvr_opt_converged_i   (bvr_opt_converged_i),
      .bvr_opt_trim_settled_i(bvr_opt_trim_settled_i),
      .bvr_opt_stalled_i     (bvr_opt_stalled_i),
      .bvr_opt_decisions_i   (bvr_opt_decisions_i),
      .bvr_opt_drops_i       (bvr_opt_drops_i),
      .bvr_opt_learn_i       (bvr_opt_learn_i),
      .bvr_opt_group_i       (bvr_opt_group_i),
      .bvr_opt_step_i        (bvr_opt_step_i),
      .bvr_dpwm_state_i      (bvr_dpwm_state_i)
  );

  // ===========================================================================
  // Global, dead-time and floor words
  // ===========================================================================
  bvr_regs_cfg #(
      .RAILS      (RAILS),
      .GLOBALS    (GLOBALS),
      .FE_CHANNELS(FE_CHANNELS)
  ) u_cfg (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pwdata_i             (bvr_pwdata_i),
      .strobe_mask_i        (strobe_mask),
      .write_i              (apb_write),
      .wsel_global_i        (wsel_global),
      .wsel_fe_range_i      (wsel_fe_range),
      .wsel_fe_chan_i       (wsel_fe_chan),
      .wsel_dt_cmd_i        (wsel_dt_cmd),
      .wsel_floor_i         (wsel_floor),
      .wsel_learn_sel_i     (wsel_learn_sel),
      .rail_boundary_write_i(rail_boundary_write),
      .period_i             (bvr_dpwm_period_i),
      .global_shadow_o      (global_shadow),
      .global_live_o        (global_live),
      .fe_range_shadow_o    (fe_range_shadow),
      .fe_range_live_o      (fe_range_live),
      .fe_chan_shadow_o     (fe_chan_shadow),
      .fe_chan_live_o       (fe_chan_live),
      .dt_cmd_shadow_o      (dt_cmd_shadow),
      .floor_shadow_o       (floor_shadow),
      .update_pending_o     (update_pending),
      .learn_sel_o          (learn_sel),
      .var_load_o           (bvr_regs_pe_var_load_o),
      .dt_wr_o              (bvr_regs_dt_wr_o),
      .dt_lh_o              (bvr_regs_dt_lh_o),
      .dt_hl_o              (bvr_regs_dt_hl_o),
      .floor_wr_o           (bvr_regs_floor_wr_o),
      .floor_lh_o           (bvr_regs_floor_lh_o),
      .floor_hl_o           (bvr_regs_floor_hl_o)
  );

  assign bvr_regs_learn_sel_o = learn_sel;

  // ===========================================================================
  // Status, interrupt and event pulses
  // ===========================================================================
  bvr_regs_status #(
      .RAILS(RAILS)
  ) u_status (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pwdata_i              (bvr_pwdata_i),
      .strobe_mask_i         (strobe_mask),
      .write_i               (apb_write),
      .clear_write_i         (clear_write),
      .clear_data_i          (clear_data),
      .wsel_fault_i          (wsel_fault),
      .wsel_irq_status_i     (wsel_irq_status),
      .wsel_irq_enable_i     (wsel_irq_enable),
      .wsel_commit_i         (wsel_commit),
      .wsel_cnt_clear_i      (wsel_cnt_clear),
      .period_i              (bvr_dpwm_period_i),
      .update_pending_i      (update_pending),
      .bvr_seq_state_i       (bvr_seq_state_i),
      .bvr_seq_nactive_i     (bvr_seq_nactive_i),
      .bvr_seq_fault_evt_i   (bvr_seq_fault_evt_i),
      .bvr_comp_commit_done_i(bvr_comp_commit_done_i),
      .bvr_prot_oc_evt_i     (bvr_prot_oc_evt_i),
      .bvr_prot_shoot_i      (bvr_prot_shoot_i),
      .bvr_fe_rej_evt_i      (bvr_fe_rej_evt_i),
      .bvr_pe_verdict_vld_i  (bvr_pe_verdict_vld_i),
      .bvr_pe_verdict_i      (bvr_pe_verdict_i),
      .bvr_pe_group_flag_i   (bvr_pe_group_flag_i),
      .bvr_pe_busy_i         (bvr_pe_busy_i),
      .bvr_pe_flag_i         (bvr_pe_flag_i),
      .bvr_pe_pair_done_i    (bvr_pe_pair_done_i),
      .bvr_pe_pair_flag_i    (bvr_pe_pair_flag_i),
      .bvr_pe_order_i        (bvr_pe_order_i),
      .bvr_pe_lead_i         (bvr_pe_lead_i),
      .bvr_pe_pool_n_i       (bvr_pe_pool_n_i),
      .bvr_pe_groups_i       (bvr_pe_groups_i),
      .bvr_opt_stalled_i     (bvr_opt_stalled_i),
      .status_word_o         (status_word),
      .irq_status_o          (irq_status),
      .irq_enable_o          (irq_enable),
      .commit_read_o         (commit_read),
      .pe_status_word_o      (pe_status_word),
      .bvr_irq_o             (bvr_irq_o),
      .commit_o              (bvr_regs_commit_o),
      .fault_clr_o           (bvr_regs_fault_clr_o),
      .cnt_clr_o             (bvr_regs_cnt_clr_o)
  );

  // ===========================================================================
  // Live configuration outputs
  // ===========================================================================
  assign bvr_regs_rail_en_o = global_live[BVR_GLOBAL_CTRL*32+BVR_CTRL_RAIL_EN_LSB+:RAILS];

  assign bvr_regs_min_pulse_o = global_live[BVR_GLOBAL_PWM_CFG*32+BVR_PWM_MIN_PULSE_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_err_adv_o = global_live[BVR_GLOBAL_PWM_CFG*32+BVR_PWM_ERR_ADV_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_iph_lead_o = global_live[BVR_GLOBAL_PWM_CFG*32+BVR_PWM_IPH_LEAD_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_umin_o = global_live[BVR_GLOBAL_COMP_CLAMP*32+BVR_CLAMP_UMIN_LSB+:BVR_DUTY_W];
  assign bvr_regs_umax_o = global_live[BVR_GLOBAL_COMP_CLAMP*32+BVR_CLAMP_UMAX_LSB+:BVR_DUTY_W];

  assign bvr_regs_oc_limit_o = global_live[BVR_GLOBAL_PROT_OC*32+BVR_OC_LIMIT_LSB+:BVR_IPH_W];
  assign bvr_regs_oc_persist_o = global_live[BVR_GLOBAL_PROT_OC*32+BVR_OC_PERSIST_LSB+:BVR_NIBBLE_FIELD_W];
  assign bvr_regs_ov_thr_o = global_live[BVR_GLOBAL_PROT_VOLT*32+BVR_VOLT_OV_THR_LSB+:BVR_ERR_W];
  assign bvr_regs_uv_thr_o = global_live[BVR_GLOBAL_PROT_VOLT*32+BVR_VOLT_UV_THR_LSB+:BVR_ERR_W];
  assign bvr_regs_uv_count_o = global_live[BVR_GLOBAL_PROT_VOLT*32+BVR_VOLT_UV_COUNT_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_share_shift_o = global_live[BVR_GLOBAL_SHARE*32+BVR_SHARE_SHIFT_LSB+:BVR_NIBBLE_FIELD_W];
  assign bvr_regs_share_pshift_o = global_live[BVR_GLOBAL_SHARE*32+BVR_SHARE_PSHIFT_LSB+:BVR_NIBBLE_FIELD_W];
  assign bvr_regs_trim_limit_o = global_live[BVR_GLOBAL_SHARE*32+BVR_SHARE_TRIM_LIMIT_LSB+:BVR_TRIM_W];
  assign bvr_regs_backoff_o = global_live[BVR_GLOBAL_DT_CFG*32+BVR_BACKOFF_LSB+:BVR_DT_W];

  // Front end
  assign bvr_regs_err_frozen_o = global_live[BVR_GLOBAL_ERR_FROZEN*32+BVR_FE_FROZEN_LSB+:BVR_CNT16_W];
  assign bvr_regs_err_soft_shift_o =
      global_live[BVR_GLOBAL_ERR_CFG*32+BVR_FE_SOFT_SHIFT_LSB+:BVR_FE_SOFT_SHIFT_W];

  genvar g;

  generate
    for (g = 0; g < FE_CHANNELS; g = g + 1) begin : g_fe
      assign bvr_regs_fe_min_o[g*BVR_FE_CODE_W+:BVR_FE_CODE_W] =
          fe_range_live[g*32+BVR_FE_MIN_LSB+:BVR_FE_CODE_W];
      assign bvr_regs_fe_max_o[g*BVR_FE_CODE_W+:BVR_FE_CODE_W] =
          fe_range_live[g*32+BVR_FE_MAX_LSB+:BVR_FE_CODE_W];
      assign bvr_regs_fe_med_o[g] = fe_chan_live[g*32+BVR_FE_MEDIAN_LSB];
      assign bvr_regs_fe_stuck_o[g*BVR_BYTE_FIELD_W+:BVR_BYTE_FIELD_W] =
          fe_chan_live[g*32+BVR_FE_STUCK_LSB+:BVR_BYTE_FIELD_W];
      assign bvr_regs_fe_stale_o[g*BVR_BYTE_FIELD_W+:BVR_BYTE_FIELD_W] =
          fe_chan_live[g*32+BVR_FE_STALE_LSB+:BVR_BYTE_FIELD_W];
    end
  endgenerate

  // Optimizer and estimator
  assign bvr_regs_opt_en_o = global_live[BVR_GLOBAL_OPT_CTRL*32+BVR_OPT_EN_LSB];
  assign bvr_regs_opt_conv_o = global_live[BVR_GLOBAL_OPT_CTRL*32+BVR_OPT_CONV_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_opt_step_o = global_live[BVR_GLOBAL_OPT_CTRL*32+BVR_OPT_STEP_LSB+:BVR_DT_W];
  assign bvr_regs_opt_step_max_o = global_live[BVR_GLOBAL_OPT_CTRL*32+BVR_OPT_STEP_MAX_LSB+:BVR_DT_W];
  assign bvr_regs_opt_settle_o = global_live[BVR_GLOBAL_OPT_SETTLE*32+BVR_OPT_SETTLE_LSB+:BVR_OPT_SETTLE_W];
  assign bvr_regs_pe_win_o = global_live[BVR_GLOBAL_PE_CFG*32+BVR_PE_WIN_LSB+:BVR_PE_WIN_W];
  assign bvr_regs_pe_settle_o = global_live[BVR_GLOBAL_PE_CFG*32+BVR_PE_SETTLE_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_pe_var_shift_o = global_live[BVR_GLOBAL_PE_CFG*32+BVR_PE_VAR_SHIFT_LSB+:BVR_NIBBLE_FIELD_W];
  assign bvr_regs_pe_k_o = global_live[BVR_GLOBAL_PE_CFG*32+BVR_PE_K_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_pe_var_init_o = global_live[BVR_GLOBAL_PE_VAR_INIT*32+BVR_PE_VAR_INIT_LSB+:BVR_WORD_W];
  assign bvr_regs_pe_rej_limit_o = global_live[BVR_GLOBAL_PE_LIMITS*32+BVR_PE_REJ_LIMIT_LSB+:BVR_PE_REJ_LIMIT_W];
  assign bvr_regs_pe_load_delta_o =
      global_live[BVR_GLOBAL_PE_LIMITS*32+BVR_PE_LOAD_DELTA_LSB+:BVR_PE_LOAD_DELTA_W];
  assign bvr_regs_pe_contrast_o =
      global_live[BVR_GLOBAL_PE_CONTRAST*32+BVR_PE_LOADC_LIM_LSB+:BVR_PE_LOADC_LIM_W];
  assign bvr_regs_opt_pairs_o =
      global_live[BVR_GLOBAL_OPT_POOL*32+BVR_OPT_PAIRS_LSB+:BVR_NIBBLE_FIELD_W];
  assign bvr_regs_opt_pairs_max_o =
      global_live[BVR_GLOBAL_OPT_POOL*32+BVR_OPT_PAIRS_MAX_LSB+:BVR_NIBBLE_FIELD_W];
  assign bvr_regs_opt_trim_step_max_o =
      global_live[BVR_GLOBAL_OPT_POOL*32+BVR_OPT_TRIM_MAX_LSB+:BVR_DT_W];
  assign bvr_regs_opt_reruns_o =
      global_live[BVR_GLOBAL_OPT_POOL*32+BVR_OPT_RERUNS_LSB+:BVR_NIBBLE_FIELD_W];
  assign bvr_regs_pe_pair_limit_o =
      global_live[BVR_GLOBAL_PE_PAIR*32+BVR_PE_PAIR_LIMIT_LSB+:BVR_PE_LOADC_LIM_W];
  assign bvr_regs_pe_offs_shift_o =
      global_live[BVR_GLOBAL_PE_PAIR*32+BVR_PE_OFFS_SHIFT_LSB+:BVR_NIBBLE_FIELD_W];

  // ===========================================================================
  // Rail banks
  // ===========================================================================

  generate
    for (g = 0; g < RAILS; g = g + 1) begin : g_rail
      bvr_regs_rail #(
          .RAILS(RAILS),
          .RAIL (g)
      ) u_rail (
          .clk             (clk),
          .rst_n           (rst_n),
          .paddr_i         (bvr_paddr_i),
          .pwdata_i        (bvr_pwdata_i),
          .strobe_mask_i   (strobe_mask),
          .write_i         (apb_write),
          .wsel_i          (wsel_rail[g*RAIL_SELS+:RAIL_SELS]),
          .period_i        (bvr_dpwm_period_i),
          .hit_o           (rail_hit[g*RAIL_SELS+:RAIL_SELS]),
          .read_only_hit_o (rail_read_only_hit[g]),
          .read_word_o     (rail_read_word[g*32+:32]),
          .boundary_write_o(rail_boundary_write[g]),
          .duty_i          (bvr_comp_duty_i[g*BVR_DUTY_W+:BVR_DUTY_W]),
          .band_i          (bvr_opt_band_i[g*2+:2]),
          .irail_i         (bvr_prot_irail_i[g*BVR_IRAIL_W+:BVR_IRAIL_W]),
          .vset_o          (bvr_regs_vset_o[g*BVR_VSET_W+:BVR_VSET_W]),
          .slew_o          (bvr_regs_slew_o[g*8+:8]),
          .force_n_o       (bvr_regs_force_n_o[g*BVR_NACT_W+:BVR_NACT_W]),
          .auto_shed_o     (bvr_regs_auto_shed_o[g]),
          .dwell_o         (bvr_regs_dwell_o[g*8+:8]),
          .add_thr_o       (bvr_regs_add_thr_o[g*10+:10]),
          .shed_thr_o      (bvr_regs_shed_thr_o[g*10+:10]),
          .err_band_o      (bvr_regs_err_band_o[g*8+:8]),
          .coef_o          (bvr_regs_coef_o[g*96+:96]),
          .shift_o         (bvr_regs_shift_o[g*BVR_SHIFT_W+:BVR_SHIFT_W]),
          .table_o         (bvr_regs_table_o[g*64+:64]),
          .band_thr_o      (bvr_regs_band_thr_o[g*39+:39]),
          .band_hyst_o     (bvr_regs_band_hyst_o[g*BVR_IRAIL_W+:BVR_IRAIL_W])
      );
    end
  endgenerate

  // Reserved bits of the stored words, the protection field and the spare
  // fault cause are read nowhere
  wire unused_inputs = ^{global_live, fe_range_live, fe_chan_live, bvr_pprot_i};

endmodule
