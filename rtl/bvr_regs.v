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
    input wire [RAILS-1:0] bvr_opt_converged_i,
    input wire [     15:0] bvr_opt_decisions_i,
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
    output wire [         7:0] bvr_regs_err_min_o,
    output wire [         7:0] bvr_regs_err_max_o,
    output wire                bvr_regs_err_med_o,
    output wire [         7:0] bvr_regs_err_stuck_o,
    output wire [         7:0] bvr_regs_err_stale_o,
    output wire [        15:0] bvr_regs_err_frozen_o,
    output wire [         2:0] bvr_regs_err_soft_shift_o,
    output wire [         9:0] bvr_regs_iph_min_o,
    output wire [         9:0] bvr_regs_iph_max_o,
    output wire                bvr_regs_iph_med_o,
    output wire [         7:0] bvr_regs_iph_stuck_o,
    output wire [         7:0] bvr_regs_iph_stale_o,
    output wire [        11:0] bvr_regs_vin_min_o,
    output wire [        11:0] bvr_regs_vin_max_o,
    output wire                bvr_regs_vin_med_o,
    output wire [         7:0] bvr_regs_vin_stuck_o,
    output wire [         7:0] bvr_regs_vin_stale_o,
    output wire [        11:0] bvr_regs_iin_min_o,
    output wire [        11:0] bvr_regs_iin_max_o,
    output wire                bvr_regs_iin_med_o,
    output wire [         7:0] bvr_regs_iin_stuck_o,
    output wire [         7:0] bvr_regs_iin_stale_o,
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
    output wire [ 9:0] bvr_regs_pe_load_delta_o
);


  `include "bvr_defs.vh"
  `include "bvr_regmap.vh"
  `include "bvr_coef_reset.vh"

  // ===========================================================================
  // Register families
  // ===========================================================================
  localparam integer GLOBALS = 21;
  localparam integer RAIL_SELS = 14;
  localparam integer WSEL_W = GLOBALS + RAILS * RAIL_SELS + 2 * BVR_PHASES + RAILS + 5;

  // Global configuration words
  localparam integer G_CTRL = 0;
  localparam integer G_PWM_CFG = 1;
  localparam integer G_COMP_CLAMP = 2;
  localparam integer G_PROT_OC = 3;
  localparam integer G_PROT_VOLT = 4;
  localparam integer G_SHARE = 5;
  localparam integer G_DT_CFG = 6;
  localparam integer G_FE_ERR_RANGE = 7;
  localparam integer G_FE_ERR_CFG = 8;
  localparam integer G_FE_ERR_FROZEN = 9;
  localparam integer G_FE_IPH_RANGE = 10;
  localparam integer G_FE_IPH_CFG = 11;
  localparam integer G_FE_VIN_RANGE = 12;
  localparam integer G_FE_VIN_CFG = 13;
  localparam integer G_FE_IIN_RANGE = 14;
  localparam integer G_FE_IIN_CFG = 15;
  localparam integer G_OPT_CTRL = 16;
  localparam integer G_OPT_SETTLE = 17;
  localparam integer G_PE_CFG = 18;
  localparam integer G_PE_VAR_INIT = 19;
  localparam integer G_PE_LIMITS = 20;

  // Build identification
  localparam integer SPLIT_A_PHASES = 4;
  localparam integer RAIL_A_PHASES = (RAILS > 1) ? SPLIT_A_PHASES : BVR_PHASES;
  localparam integer RAIL_B_PHASES = BVR_PHASES - RAIL_A_PHASES;
  localparam [31:0] BUILD_VALUE       = (BVR_PHASES << BVR_BUILD_PHASES_LSB) |
                                        (RAILS << BVR_BUILD_RAILS_LSB) |
                                        (RAIL_A_PHASES << BVR_BUILD_RAIL_A_LSB) |
                                        (RAIL_B_PHASES << BVR_BUILD_RAIL_B_LSB);

  // Bits that exist in this build
  localparam [31:0] RAIL_MASK = (32'd1 << RAILS) - 32'd1;
  localparam [31:0] IRQ_MASK          = (RAILS > 1) ? BVR_MASK_IRQ :
                                        (BVR_MASK_IRQ & ~(32'd1 << BVR_IRQ_FAULT1));

  // ===========================================================================
  // Map functions
  // ===========================================================================
  function [11:0] word_addr(input [11:0] base, input [11:0] index);
    begin
      word_addr = base + BVR_REG_WORD * index;
    end
  endfunction

  function [11:0] global_addr(input integer index);
    begin
      case (index)
        G_CTRL:          global_addr = BVR_REG_CTRL;
        G_PWM_CFG:       global_addr = BVR_REG_PWM_CFG;
        G_COMP_CLAMP:    global_addr = BVR_REG_COMP_CLAMP;
        G_PROT_OC:       global_addr = BVR_REG_PROT_OC;
        G_PROT_VOLT:     global_addr = BVR_REG_PROT_VOLT;
        G_SHARE:         global_addr = BVR_REG_SHARE;
        G_DT_CFG:        global_addr = BVR_REG_DT_CFG;
        G_FE_ERR_RANGE:  global_addr = BVR_REG_FE_ERR_RANGE;
        G_FE_ERR_CFG:    global_addr = BVR_REG_FE_ERR_CFG;
        G_FE_ERR_FROZEN: global_addr = BVR_REG_FE_ERR_FROZEN;
        G_FE_IPH_RANGE:  global_addr = BVR_REG_FE_IPH_RANGE;
        G_FE_IPH_CFG:    global_addr = BVR_REG_FE_IPH_CFG;
        G_FE_VIN_RANGE:  global_addr = BVR_REG_FE_VIN_RANGE;
        G_FE_VIN_CFG:    global_addr = BVR_REG_FE_VIN_CFG;
        G_FE_IIN_RANGE:  global_addr = BVR_REG_FE_IIN_RANGE;
        G_FE_IIN_CFG:    global_addr = BVR_REG_FE_IIN_CFG;
        G_OPT_CTRL:      global_addr = BVR_REG_OPT_CTRL;
        G_OPT_SETTLE:    global_addr = BVR_REG_OPT_SETTLE;
        G_PE_CFG:        global_addr = BVR_REG_PE_CFG;
        G_PE_VAR_INIT:   global_addr = BVR_REG_PE_VAR_INIT;
        default:         global_addr = BVR_REG_PE_LIMITS;
      endcase
    end
  endfunction

  function [31:0] global_mask(input integer index);
    begin
      case (index)
        G_CTRL:          global_mask = BVR_MASK_CTRL & RAIL_MASK;
        G_PWM_CFG:       global_mask = BVR_MASK_PWM_CFG;
        G_COMP_CLAMP:    global_mask = BVR_MASK_COMP_CLAMP;
        G_PROT_OC:       global_mask = BVR_MASK_PROT_OC;
        G_PROT_VOLT:     global_mask = BVR_MASK_PROT_VOLT;
        G_SHARE:         global_mask = BVR_MASK_SHARE;
        G_DT_CFG:        global_mask = BVR_MASK_DT_CFG;
        G_FE_ERR_RANGE:  global_mask = BVR_MASK_FE_ERR_RANGE;
        G_FE_ERR_CFG:    global_mask = BVR_MASK_FE_ERR_CFG;
        G_FE_ERR_FROZEN: global_mask = BVR_MASK_FE_FROZEN;
        G_FE_IPH_RANGE:  global_mask = BVR_MASK_FE_IPH_RANGE;
        G_FE_VIN_RANGE:  global_mask = BVR_MASK_FE_VI_RANGE;
        G_FE_IIN_RANGE:  global_mask = BVR_MASK_FE_VI_RANGE;
        G_OPT_CTRL:      global_mask = BVR_MASK_OPT_CTRL;
        G_OPT_SETTLE:    global_mask = BVR_MASK_OPT_SETTLE;
        G_PE_CFG:        global_mask = BVR_MASK_PE_CFG;
        G_PE_VAR_INIT:   global_mask = BVR_MASK_PE_VAR_INIT;
        G_PE_LIMITS:     global_mask = BVR_MASK_PE_LIMITS;
        default:         global_mask = BVR_MASK_FE_CFG;
      endcase
    end
  endfunction

  function [31:0] global_reset(input integer index);
    begin
      case (index)
        G_CTRL:          global_reset = BVR_RESET_CTRL & RAIL_MASK;
        G_PWM_CFG:       global_reset = BVR_RESET_PWM_CFG;
        G_COMP_CLAMP:    global_reset = BVR_RESET_COMP_CLAMP;
        G_PROT_OC:       global_reset = BVR_RESET_PROT_OC;
        G_PROT_VOLT:     global_reset = BVR_RESET_PROT_VOLT;
        G_SHARE:         global_reset = BVR_RESET_SHARE;
        G_DT_CFG:        global_reset = BVR_RESET_DT_CFG;
        G_FE_ERR_RANGE:  global_reset = BVR_RESET_FE_ERR_RANGE;
        G_FE_ERR_CFG:    global_reset = BVR_RESET_FE_ERR_CFG;
        G_FE_ERR_FROZEN: global_reset = BVR_RESET_FE_FROZEN;
        G_FE_IPH_RANGE:  global_reset = BVR_RESET_FE_IPH_RANGE;
        G_FE_IPH_CFG:    global_reset = BVR_RESET_FE_IPH_CFG;
        G_FE_VIN_RANGE:  global_reset = BVR_RESET_FE_VI_RANGE;
        G_FE_VIN_CFG:    global_reset = BVR_RESET_FE_VIN_CFG;
        G_FE_IIN_RANGE:  global_reset = BVR_RESET_FE_VI_RANGE;
        G_FE_IIN_CFG:    global_reset = BVR_RESET_FE_IIN_CFG;
        G_OPT_CTRL:      global_reset = BVR_RESET_OPT_CTRL;
        G_OPT_SETTLE:    global_reset = BVR_RESET_OPT_SETTLE;
        G_PE_CFG:        global_reset = BVR_RESET_PE_CFG;
        G_PE_VAR_INIT:   global_reset = BVR_RESET_PE_VAR_INIT;
        default:         global_reset = BVR_RESET_PE_LIMITS;
      endcase
    end
  endfunction

  function [BVR_DT_W-1:0] floor_limit(input [BVR_DT_W-1:0] value);
    begin
      floor_limit = (value > BVR_DT_MAX[BVR_DT_W-1:0]) ? BVR_DT_MAX[BVR_DT_W-1:0] : value;
    end
  endfunction

  function [31:0] floor_word(input [31:0] word);
    begin
      floor_word                          = word;
      floor_word[BVR_DT_LH_LSB+:BVR_DT_W] = floor_limit(word[BVR_DT_LH_LSB+:BVR_DT_W]);
      floor_word[BVR_DT_HL_LSB+:BVR_DT_W] = floor_limit(word[BVR_DT_HL_LSB+:BVR_DT_W]);
    end
  endfunction

  // ===========================================================================
  // APB handshake
  // ===========================================================================
  reg               ready_q;
  reg  [      31:0] rdata_q;
  reg               learn_read_q;
  reg               error_q;
  reg  [WSEL_W-1:0] wsel_q;

  wire              apb_setup;
  wire              apb_access;
  wire              apb_capture;
  wire              apb_write;
  wire [      31:0] strobe_mask;

  // Stalled access cycles reload the decode, so a transfer held over the
  // reset release completes with data of the released registers.
  assign apb_setup = bvr_psel_i & ~bvr_penable_i;
  assign apb_access = bvr_psel_i & bvr_penable_i;
  assign apb_capture = apb_setup | (apb_access & ~ready_q);
  assign apb_write = apb_access & ready_q & bvr_pwrite_i & (|bvr_pstrb_i);
  assign strobe_mask = {
    {8{bvr_pstrb_i[3]}}, {8{bvr_pstrb_i[2]}}, {8{bvr_pstrb_i[1]}}, {8{bvr_pstrb_i[0]}}
  };

  // LEARN is taken from the optimizer in the access phase rather than the
  // setup phase, because its readback flop lags a LEARN_SEL write by one cycle
  // and a read may be set up in the cycle right after that write.
  assign bvr_prdata_o = learn_read_q ? {{(32 - BVR_LEARN_W) {1'b0}}, bvr_opt_learn_i} : rdata_q;
  assign bvr_pready_o = ready_q;
  assign bvr_pslverr_o = error_q & ready_q;

  function [31:0] write_merge(input [31:0] old_word, input [31:0] field_mask);
    begin
      write_merge = (old_word & ~(strobe_mask & field_mask)) |
                    (bvr_pwdata_i & strobe_mask & field_mask);
    end
  endfunction

  // ===========================================================================
  // Storage nets
  // ===========================================================================
  wire [     GLOBALS*32-1:0] global_shadow;
  wire [     GLOBALS*32-1:0] global_live;
  wire [RAILS*RAIL_SELS-1:0] rail_hit;
  wire [          RAILS-1:0] rail_read_only_hit;
  wire [       RAILS*32-1:0] rail_read_word;
  wire [          RAILS-1:0] rail_boundary_write;
  wire [  BVR_PHASES*32-1:0] dt_cmd_shadow;
  wire [  BVR_PHASES*32-1:0] floor_shadow;
  wire [               31:0] status_word;
  wire [      BVR_IRQ_W-1:0] irq_status;
  wire [      BVR_IRQ_W-1:0] irq_enable;
  wire [          RAILS-1:0] commit_read;
  wire [               31:0] opt_status_word;
  wire [               31:0] pe_status_word;
  wire [BVR_LEARN_SEL_W-1:0] learn_sel;

  // Write selects, registered in the setup phase
  wire [        GLOBALS-1:0] wsel_global;
  wire [RAILS*RAIL_SELS-1:0] wsel_rail;
  wire [     BVR_PHASES-1:0] wsel_dt_cmd;
  wire [     BVR_PHASES-1:0] wsel_floor;
  wire [          RAILS-1:0] wsel_fault;
  wire                       wsel_irq_status;
  wire                       wsel_irq_enable;
  wire                       wsel_commit;
  wire                       wsel_cnt_clear;
  wire                       wsel_learn_sel;

  assign {wsel_global, wsel_rail, wsel_dt_cmd, wsel_floor,
          wsel_fault, wsel_irq_status, wsel_irq_enable, wsel_commit,
          wsel_cnt_clear, wsel_learn_sel} = wsel_q;

  // ===========================================================================
  // Address decode and read mux
  // ===========================================================================
  reg     [   GLOBALS-1:0] hit_global;
  reg     [BVR_PHASES-1:0] hit_dt_cmd;
  reg     [BVR_PHASES-1:0] hit_floor;
  reg     [     RAILS-1:0] hit_fault;
  reg                      hit_irq_status;
  reg                      hit_irq_enable;
  reg                      hit_commit;
  reg                      hit_cnt_clear;
  reg                      hit_learn_sel;
  reg                      hit_learn;
  reg                      hit_read_only;
  reg     [          31:0] read_word;

  wire    [    WSEL_W-1:0] hit_write;
  wire                     mapped;
  integer                  i;
  integer                  r;

  always @* begin
    hit_global     = {GLOBALS{1'b0}};
    hit_dt_cmd     = {BVR_PHASES{1'b0}};
    hit_floor      = {BVR_PHASES{1'b0}};
    hit_fault      = {RAILS{1'b0}};
    hit_irq_status = 1'b0;
    hit_irq_enable = 1'b0;
    hit_commit     = 1'b0;
    hit_cnt_clear  = 1'b0;
    hit_learn_sel  = 1'b0;
    hit_learn      = 1'b0;
    hit_read_only  = 1'b0;
    read_word      = 32'd0;

    // Fixed global registers
    case (bvr_paddr_i)
      BVR_REG_ID: begin
        hit_read_only = 1'b1;
        read_word     = BVR_ID_VALUE;
      end
      BVR_REG_BUILD: begin
        hit_read_only = 1'b1;
        read_word     = BUILD_VALUE;
      end
      BVR_REG_STATUS: begin
        hit_read_only = 1'b1;
        read_word     = status_word;
      end
      BVR_REG_IRQ_STATUS: begin
        hit_irq_status = 1'b1;
        read_word      = {{(32 - BVR_IRQ_W) {1'b0}}, irq_status};
      end
      BVR_REG_IRQ_ENABLE: begin
        hit_irq_enable = 1'b1;
        read_word      = {{(32 - BVR_IRQ_W) {1'b0}}, irq_enable};
      end
      BVR_REG_COMMIT: begin
        hit_commit = 1'b1;
        read_word  = {{(32 - RAILS) {1'b0}}, commit_read};
      end
      BVR_REG_CNT_CLEAR: begin
        hit_cnt_clear = 1'b1;
      end
      BVR_REG_OC_CNT: begin
        hit_read_only = 1'b1;
        read_word     = {16'd0, bvr_prot_oc_cnt_i} << BVR_COUNT_LSB;
      end

      // Optimizer and estimator
      BVR_REG_LEARN_SEL: begin
        hit_learn_sel = 1'b1;
        read_word     = {{(32 - BVR_LEARN_SEL_W) {1'b0}}, learn_sel};
      end
      BVR_REG_LEARN: begin
        hit_read_only = 1'b1;
        hit_learn     = 1'b1;
      end
      BVR_REG_OPT_STATUS: begin
        hit_read_only = 1'b1;
        read_word     = opt_status_word;
      end
      BVR_REG_OPT_DECISIONS: begin
        hit_read_only = 1'b1;
        read_word     = {16'd0, bvr_opt_decisions_i} << BVR_OPT_DECISIONS_LSB;
      end
      BVR_REG_PE_DP: begin
        hit_read_only = 1'b1;
        read_word     = {{8{bvr_pe_dp_i[BVR_PE_CONTRAST_W-1]}}, bvr_pe_dp_i} << BVR_PE_CONTRAST_LSB;
      end
      BVR_REG_PE_Z: begin
        hit_read_only = 1'b1;
        read_word     = {{8{bvr_pe_z_i[BVR_PE_CONTRAST_W-1]}}, bvr_pe_z_i} << BVR_PE_CONTRAST_LSB;
      end
      BVR_REG_PE_VAR_LO: begin
        hit_read_only = 1'b1;
        read_word     = bvr_pe_var_i[BVR_WORD_W-1:0];
      end
      BVR_REG_PE_VAR_HI: begin
        hit_read_only = 1'b1;
        read_word     = {18'd0, bvr_pe_var_i[BVR_PE_VAR_W-1:BVR_PE_VAR_HI_LSB]};
      end
      BVR_REG_PE_STATUS: begin
        hit_read_only = 1'b1;
        read_word     = pe_status_word;
      end
      BVR_REG_PHASE_STATE: begin
        hit_read_only = 1'b1;
        read_word     = {14'd0, bvr_dpwm_state_i} << BVR_PHASE_STATE_LSB;
      end
      default: ;
    endcase

    // Configuration words
    for (i = 0; i < GLOBALS; i = i + 1) begin
      if (bvr_paddr_i == global_addr(i)) begin
        hit_global[i] = 1'b1;
        read_word     = read_word | global_shadow[i*32+:32];
      end
    end

    // Per rail
    for (r = 0; r < RAILS; r = r + 1) begin
      if (bvr_paddr_i == BVR_REG_FAULT0 + BVR_REG_WORD * r[11:0]) begin
        hit_fault[r] = 1'b1;
        read_word    = read_word | ({24'd0, bvr_seq_fault_i[r*8+:8]} & BVR_MASK_FAULT);
      end
      hit_read_only = hit_read_only | rail_read_only_hit[r];
      read_word     = read_word | rail_read_word[r*32+:32];
    end

    // Per phase
    for (i = 0; i < BVR_PHASES; i = i + 1) begin
      if (bvr_paddr_i == word_addr(BVR_REG_DT_LIVE, i[11:0])) begin
        hit_read_only = 1'b1;
        read_word     = read_word |
                        ({24'd0, bvr_opt_dt_lh_i[i*8+:8]} << BVR_DT_LH_LSB) |
                        ({24'd0, bvr_opt_dt_hl_i[i*8+:8]} << BVR_DT_HL_LSB) |
                        ({24'd0, bvr_opt_floor_lh_i[i*8+:8]} << BVR_DT_FLOOR_LH_LSB) |
                        ({24'd0, bvr_opt_floor_hl_i[i*8+:8]} << BVR_DT_FLOOR_HL_LSB);
      end
      if (bvr_paddr_i == word_addr(BVR_REG_DT_CMD, i[11:0])) begin
        hit_dt_cmd[i] = 1'b1;
        read_word     = read_word | dt_cmd_shadow[i*32+:32];
      end
      if (bvr_paddr_i == word_addr(BVR_REG_FLOOR, i[11:0])) begin
        hit_floor[i] = 1'b1;
        read_word    = read_word | floor_shadow[i*32+:32];
      end
      if (bvr_paddr_i == word_addr(BVR_REG_SHOOT_CNT, i[11:0])) begin
        hit_read_only = 1'b1;
        read_word     = read_word | ({16'd0, bvr_prot_shoot_cnt_i[i*16+:16]} << BVR_COUNT_LSB);
      end
    end

    // Reject counters, the rail-1 error channel only with two rails
    for (i = 0; i < BVR_REJ_CHANNELS; i = i + 1) begin
      if ((i < RAILS || i >= BVR_ERR_CHANNELS) && bvr_paddr_i == word_addr(
              BVR_REG_REJ_CNT, i[11:0]
          )) begin
        hit_read_only = 1'b1;
        read_word     = read_word | ({16'd0, bvr_fe_rej_cnt_i[i*16+:16]} << BVR_COUNT_LSB);
      end
    end
  end

  assign hit_write = {
    hit_global,
    rail_hit,
    hit_dt_cmd,
    hit_floor,
    hit_fault,
    hit_irq_status,
    hit_irq_enable,
    hit_commit,
    hit_cnt_clear,
    hit_learn_sel
  };
  assign mapped = hit_read_only | (|hit_write);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      rdata_q      <= 32'd0;
      learn_read_q <= 1'b0;
      error_q      <= 1'b0;
      wsel_q       <= {WSEL_W{1'b0}};
    end else begin
      ready_q <= 1'b1;
      if (apb_capture) begin
        rdata_q      <= read_word;
        learn_read_q <= hit_learn & ~bvr_pwrite_i;
        error_q      <= ~mapped | (bvr_pwrite_i & hit_read_only);
        wsel_q       <= hit_write & {WSEL_W{bvr_pwrite_i}};
      end else begin
        learn_read_q <= 1'b0;
        error_q      <= 1'b0;
        wsel_q       <= {WSEL_W{1'b0}};
      end
    end
  end

  // ===========================================================================
  // Shadow and live configuration
  // ===========================================================================
  genvar g;

  generate
    for (g = 0; g < GLOBALS; g = g + 1) begin : g_global
      reg  [31:0] shadow_q;
      reg  [31:0] live_q;
      wire [31:0] write_value = write_merge(shadow_q, global_mask(g));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q <= global_reset(g);
          live_q   <= global_reset(g);
        end else begin
          if (apb_write && wsel_global[g]) begin
            shadow_q <= write_value;
          end
          if (bvr_dpwm_period_i) begin
            live_q <= shadow_q;
          end
        end
      end

      assign global_shadow[g*32+:32] = shadow_q;
      assign global_live[g*32+:32]   = live_q;
    end

  endgenerate

  // ===========================================================================
  // Dead-time and floor writes
  // ===========================================================================
  // The store takes a written phase in the period-strobe cycle itself, so the
  // write pulses are combinational from the pending flags.
  generate
    for (g = 0; g < BVR_PHASES; g = g + 1) begin : g_phase
      reg  [31:0] dt_cmd_q;
      reg  [31:0] floor_q;
      reg         dt_pend_q;
      reg         floor_pend_q;
      wire [31:0] dt_cmd_value = write_merge(dt_cmd_q, BVR_MASK_DT_PAIR);
      wire [31:0] floor_value = floor_word(write_merge(floor_q, BVR_MASK_DT_PAIR));
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dt_cmd_q     <= BVR_RESET_DT_PAIR;
          floor_q      <= BVR_RESET_FLOOR;
          dt_pend_q    <= 1'b0;
          floor_pend_q <= 1'b0;
        end else begin
          if (apb_write && wsel_dt_cmd[g]) begin
            dt_cmd_q  <= dt_cmd_value;
            dt_pend_q <= 1'b1;
          end else if (bvr_dpwm_period_i) begin
            dt_pend_q <= 1'b0;
          end

          if (apb_write && wsel_floor[g]) begin
            floor_q      <= floor_value;
            floor_pend_q <= 1'b1;
          end else if (bvr_dpwm_period_i) begin
            floor_pend_q <= 1'b0;
          end
        end
      end

      assign dt_cmd_shadow[g*32+:32]     = dt_cmd_q;
      assign floor_shadow[g*32+:32]      = floor_q;
      assign bvr_regs_dt_wr_o[g]         = bvr_dpwm_period_i & dt_pend_q;
      assign bvr_regs_floor_wr_o[g]      = bvr_dpwm_period_i & floor_pend_q;
      assign bvr_regs_dt_lh_o[g*8+:8]    = dt_cmd_q[BVR_DT_LH_LSB+:BVR_DT_W];
      assign bvr_regs_dt_hl_o[g*8+:8]    = dt_cmd_q[BVR_DT_HL_LSB+:BVR_DT_W];
      assign bvr_regs_floor_lh_o[g*8+:8] = floor_q[BVR_DT_LH_LSB+:BVR_DT_W];
      assign bvr_regs_floor_hl_o[g*8+:8] = floor_q[BVR_DT_HL_LSB+:BVR_DT_W];
    end
  endgenerate

  // ===========================================================================
  // Update pending
  // ===========================================================================
  reg  update_pending_q;
  wire boundary_write;

  assign boundary_write = apb_write &
                          (|{wsel_global, wsel_dt_cmd, wsel_floor, rail_boundary_write});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_pending_q <= 1'b0;
    end else if (boundary_write) begin
      update_pending_q <= 1'b1;
    end else if (bvr_dpwm_period_i) begin
      update_pending_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Coefficient commit
  // ===========================================================================
  reg  [RAILS-1:0] commit_pend_q;
  reg  [RAILS-1:0] commit_armed_q;
  wire [RAILS-1:0] commit_set;
  wire [RAILS-1:0] commit_arm;

  // A commit written while armed, or in the cycle it arms, is absorbed because
  // the copy that follows already takes the current shadow bank.
  assign commit_set  = {RAILS{apb_write & wsel_commit & bvr_pstrb_i[0]}} & bvr_pwdata_i[RAILS-1:0];
  assign commit_arm  = {RAILS{bvr_dpwm_period_i}} & commit_pend_q;
  assign commit_read = commit_pend_q | commit_armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pend_q  <= {RAILS{1'b0}};
      commit_armed_q <= {RAILS{1'b0}};
    end else begin
      commit_pend_q <= (commit_pend_q & ~commit_arm) | (commit_set & ~commit_armed_q & ~commit_arm);
      commit_armed_q <= commit_arm | (commit_armed_q & ~bvr_comp_commit_done_i);
    end
  end

  assign bvr_regs_commit_o = commit_armed_q;

  // ===========================================================================
  // Interrupt
  // ===========================================================================
  reg  [BVR_IRQ_W-1:0] irq_status_q;
  reg  [BVR_IRQ_W-1:0] irq_enable_q;
  reg                  irq_q;
  wire [BVR_IRQ_W-1:0] irq_set;
  wire [BVR_IRQ_W-1:0] irq_clear;
  wire [BVR_IRQ_W-1:0] irq_status_next;
  wire [BVR_IRQ_W-1:0] irq_enable_next;
  wire [BVR_IRQ_W-1:0] irq_enable_write;

  assign irq_set[BVR_IRQ_FAULT0] = bvr_seq_fault_evt_i[0];
  assign irq_set[BVR_IRQ_FAULT1] = (RAILS > 1) & bvr_seq_fault_evt_i[RAILS-1];
  assign irq_set[BVR_IRQ_SHOOT] = |bvr_prot_shoot_i;
  assign irq_set[BVR_IRQ_OC_CUT] = bvr_prot_oc_evt_i;
  assign irq_set[BVR_IRQ_REJECT] = bvr_fe_rej_evt_i;

  assign irq_clear       = {BVR_IRQ_W{apb_write & wsel_irq_status}} &
                           bvr_pwdata_i[BVR_IRQ_W-1:0] & strobe_mask[BVR_IRQ_W-1:0];
  assign irq_status_next = ((irq_status_q & ~irq_clear) | irq_set) & IRQ_MASK[BVR_IRQ_W-1:0];
  assign irq_enable_write = {BVR_IRQ_W{apb_write & wsel_irq_enable}} &
                            strobe_mask[BVR_IRQ_W-1:0] & IRQ_MASK[BVR_IRQ_W-1:0];
  assign irq_enable_next  = (irq_enable_q & ~irq_enable_write) |
                            (bvr_pwdata_i[BVR_IRQ_W-1:0] & irq_enable_write);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {BVR_IRQ_W{1'b0}};
      irq_enable_q <= {BVR_IRQ_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq_status = irq_status_q;
  assign irq_enable = irq_enable_q;
  assign bvr_irq_o  = irq_q;

  // ===========================================================================
  // Fault clear and counter clear pulses
  // ===========================================================================
  generate
    for (g = 0; g < RAILS; g = g + 1) begin : g_fault_clr
      assign bvr_regs_fault_clr_o[g*8+:8] = {8{apb_write & wsel_fault[g]}} &
                                            bvr_pwdata_i[7:0] & strobe_mask[7:0] &
                                            BVR_MASK_FAULT[7:0];
    end
  endgenerate

  assign bvr_regs_cnt_clr_o = apb_write & wsel_cnt_clear & bvr_pwdata_i[0] & bvr_pstrb_i[0];

  // ===========================================================================
  // Status
  // ===========================================================================
  reg     [31:0] status_comb;
  integer        rail;

  // The loop index is private to this block, because a shared one reads as
  // multiply driven in Yosys.
  always @* begin
    status_comb = 32'd0;
    for (rail = 0; rail < RAILS; rail = rail + 1) begin
      status_comb[BVR_STATUS_STATE_LSB+BVR_STATUS_STATE_STEP*rail+:2] = bvr_seq_state_i[rail*2+:2];
      status_comb[BVR_STATUS_N_LSB+BVR_STATUS_N_STEP*rail+:BVR_NACT_W] =
          bvr_seq_nactive_i[rail*BVR_NACT_W+:BVR_NACT_W];
      status_comb[BVR_STATUS_COMMIT_LSB+rail] = commit_read[rail];
    end
    status_comb[BVR_STATUS_UPDATE_PENDING] = update_pending_q;
  end

  assign status_word = status_comb;

  // ===========================================================================
  // Live configuration outputs
  // ===========================================================================

  assign bvr_regs_rail_en_o = global_live[G_CTRL*32+BVR_CTRL_RAIL_EN_LSB+:RAILS];

  assign bvr_regs_min_pulse_o = global_live[G_PWM_CFG*32+BVR_PWM_MIN_PULSE_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_err_adv_o = global_live[G_PWM_CFG*32+BVR_PWM_ERR_ADV_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_iph_lead_o = global_live[G_PWM_CFG*32+BVR_PWM_IPH_LEAD_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_umin_o = global_live[G_COMP_CLAMP*32+BVR_CLAMP_UMIN_LSB+:BVR_DUTY_W];
  assign bvr_regs_umax_o = global_live[G_COMP_CLAMP*32+BVR_CLAMP_UMAX_LSB+:BVR_DUTY_W];

  assign bvr_regs_oc_limit_o = global_live[G_PROT_OC*32+BVR_OC_LIMIT_LSB+:BVR_IPH_W];
  assign bvr_regs_oc_persist_o = global_live[G_PROT_OC*32+BVR_OC_PERSIST_LSB+:BVR_NIBBLE_FIELD_W];
  assign bvr_regs_ov_thr_o = global_live[G_PROT_VOLT*32+BVR_VOLT_OV_THR_LSB+:BVR_ERR_W];
  assign bvr_regs_uv_thr_o = global_live[G_PROT_VOLT*32+BVR_VOLT_UV_THR_LSB+:BVR_ERR_W];
  assign bvr_regs_uv_count_o = global_live[G_PROT_VOLT*32+BVR_VOLT_UV_COUNT_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_share_shift_o = global_live[G_SHARE*32+BVR_SHARE_SHIFT_LSB+:BVR_NIBBLE_FIELD_W];
  assign bvr_regs_share_pshift_o = global_live[G_SHARE*32+BVR_SHARE_PSHIFT_LSB+:BVR_NIBBLE_FIELD_W];
  assign bvr_regs_trim_limit_o = global_live[G_SHARE*32+BVR_SHARE_TRIM_LIMIT_LSB+:BVR_TRIM_W];
  assign bvr_regs_backoff_o = global_live[G_DT_CFG*32+BVR_BACKOFF_LSB+:BVR_DT_W];

  // Front end
  assign bvr_regs_err_min_o = global_live[G_FE_ERR_RANGE*32+BVR_FE_MIN_LSB+:BVR_ERR_W];
  assign bvr_regs_err_max_o = global_live[G_FE_ERR_RANGE*32+BVR_FE_ERR_MAX_LSB+:BVR_ERR_W];
  assign bvr_regs_err_med_o = global_live[G_FE_ERR_CFG*32+BVR_FE_MEDIAN_LSB];
  assign bvr_regs_err_stuck_o = global_live[G_FE_ERR_CFG*32+BVR_FE_STUCK_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_err_stale_o = global_live[G_FE_ERR_CFG*32+BVR_FE_STALE_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_err_frozen_o = global_live[G_FE_ERR_FROZEN*32+BVR_FE_FROZEN_LSB+:BVR_CNT16_W];
  assign bvr_regs_err_soft_shift_o =
      global_live[G_FE_ERR_CFG*32+BVR_FE_SOFT_SHIFT_LSB+:BVR_FE_SOFT_SHIFT_W];
  assign bvr_regs_iph_min_o = global_live[G_FE_IPH_RANGE*32+BVR_FE_MIN_LSB+:BVR_IPH_W];
  assign bvr_regs_iph_max_o = global_live[G_FE_IPH_RANGE*32+BVR_FE_MAX_LSB+:BVR_IPH_W];
  assign bvr_regs_iph_med_o = global_live[G_FE_IPH_CFG*32+BVR_FE_MEDIAN_LSB];
  assign bvr_regs_iph_stuck_o = global_live[G_FE_IPH_CFG*32+BVR_FE_STUCK_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_iph_stale_o = global_live[G_FE_IPH_CFG*32+BVR_FE_STALE_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_vin_min_o = global_live[G_FE_VIN_RANGE*32+BVR_FE_MIN_LSB+:BVR_VIN_W];
  assign bvr_regs_vin_max_o = global_live[G_FE_VIN_RANGE*32+BVR_FE_MAX_LSB+:BVR_VIN_W];
  assign bvr_regs_vin_med_o = global_live[G_FE_VIN_CFG*32+BVR_FE_MEDIAN_LSB];
  assign bvr_regs_vin_stuck_o = global_live[G_FE_VIN_CFG*32+BVR_FE_STUCK_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_vin_stale_o = global_live[G_FE_VIN_CFG*32+BVR_FE_STALE_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_iin_min_o = global_live[G_FE_IIN_RANGE*32+BVR_FE_MIN_LSB+:BVR_IIN_W];
  assign bvr_regs_iin_max_o = global_live[G_FE_IIN_RANGE*32+BVR_FE_MAX_LSB+:BVR_IIN_W];
  assign bvr_regs_iin_med_o = global_live[G_FE_IIN_CFG*32+BVR_FE_MEDIAN_LSB];
  assign bvr_regs_iin_stuck_o = global_live[G_FE_IIN_CFG*32+BVR_FE_STUCK_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_iin_stale_o = global_live[G_FE_IIN_CFG*32+BVR_FE_STALE_LSB+:BVR_BYTE_FIELD_W];

  // Optimizer and estimator
  assign bvr_regs_opt_en_o = global_live[G_OPT_CTRL*32+BVR_OPT_EN_LSB];
  assign bvr_regs_opt_conv_o = global_live[G_OPT_CTRL*32+BVR_OPT_CONV_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_opt_step_o = global_live[G_OPT_CTRL*32+BVR_OPT_STEP_LSB+:BVR_DT_W];
  assign bvr_regs_opt_step_max_o = global_live[G_OPT_CTRL*32+BVR_OPT_STEP_MAX_LSB+:BVR_DT_W];
  assign bvr_regs_opt_settle_o = global_live[G_OPT_SETTLE*32+BVR_OPT_SETTLE_LSB+:BVR_OPT_SETTLE_W];
  assign bvr_regs_pe_win_o = global_live[G_PE_CFG*32+BVR_PE_WIN_LSB+:BVR_PE_WIN_W];
  assign bvr_regs_pe_settle_o = global_live[G_PE_CFG*32+BVR_PE_SETTLE_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_pe_var_shift_o = global_live[G_PE_CFG*32+BVR_PE_VAR_SHIFT_LSB+:BVR_NIBBLE_FIELD_W];
  assign bvr_regs_pe_k_o = global_live[G_PE_CFG*32+BVR_PE_K_LSB+:BVR_BYTE_FIELD_W];
  assign bvr_regs_pe_var_init_o = global_live[G_PE_VAR_INIT*32+BVR_PE_VAR_INIT_LSB+:BVR_WORD_W];
  assign bvr_regs_pe_rej_limit_o = global_live[G_PE_LIMITS*32+BVR_PE_REJ_LIMIT_LSB+:BVR_PE_REJ_LIMIT_W];
  assign bvr_regs_pe_load_delta_o =
      global_live[G_PE_LIMITS*32+BVR_PE_LOAD_DELTA_LSB+:BVR_PE_LOAD_DELTA_W];

  // ===========================================================================
  // Learned-optimum select
  // ===========================================================================
  reg [BVR_LEARN_SEL_W-1:0] learn_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_sel_q <= BVR_RST_LEARN_SEL;
    end else if (apb_write && wsel_learn_sel && bvr_pstrb_i[0]) begin
      learn_sel_q <= bvr_pwdata_i[BVR_LEARN_SEL_W-1:0];
    end
  end

  assign learn_sel            = learn_sel_q;
  assign bvr_regs_learn_sel_o = learn_sel_q;

  // ===========================================================================
  // Variance reload
  // ===========================================================================
  // The pulse comes one cycle after the boundary, when the new PE_VAR_INIT
  // value is already live at the estimator.
  reg var_init_pend_q;
  reg var_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_init_pend_q <= 1'b0;
      var_load_q      <= 1'b0;
    end else begin
      var_load_q <= bvr_dpwm_period_i & var_init_pend_q;
      if (apb_write && wsel_global[G_PE_VAR_INIT]) begin
        var_init_pend_q <= 1'b1;
      end else if (bvr_dpwm_period_i) begin
        var_init_pend_q <= 1'b0;
      end
    end
  end

  assign bvr_regs_pe_var_load_o = var_load_q;

  // ===========================================================================
  // Optimizer and estimator status
  // ===========================================================================
  reg [BVR_VERDICT_W-1:0] verdict_q;
  reg                     group_flag_q;
  reg [             31:0] opt_status_comb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q    <= {BVR_VERDICT_W{1'b0}};
      group_flag_q <= 1'b0;
    end else if (bvr_pe_verdict_vld_i) begin
      verdict_q    <= bvr_pe_verdict_i;
      group_flag_q <= bvr_pe_group_flag_i;
    end
  end

  assign pe_status_word = ({30'd0, verdict_q} << BVR_PE_VERDICT_LSB) |
                          ({31'd0, group_flag_q} << BVR_PE_GROUP_FLAG) |
                          ({31'd0, bvr_pe_busy_i} << BVR_PE_BUSY) |
                          ({31'd0, bvr_pe_flag_i} << BVR_PE_WIN_FLAG);

  always @* begin
    opt_status_comb                                     = 32'd0;
    opt_status_comb[BVR_OPT_CONVERGED_LSB+:RAILS]       = bvr_opt_converged_i;
    opt_status_comb[BVR_OPT_GROUP_LSB+:BVR_OPT_GROUP_W] = bvr_opt_group_i;
    opt_status_comb[BVR_OPT_CUR_STEP_LSB+:BVR_DT_W]     = bvr_opt_step_i;
  end

  assign opt_status_word = opt_status_comb;

  // ===========================================================================
  // Rail banks
  // ===========================================================================
  generate
    for (g = 0; g < RAILS; g = g + 1) begin : g_rail
      bvr_regs_rail #(
          .RAIL(g)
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
  wire unused_inputs = ^{global_live, bvr_pprot_i, bvr_fe_rej_cnt_i, bvr_seq_fault_i};

endmodule
