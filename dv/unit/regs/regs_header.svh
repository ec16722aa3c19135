// =============================================================================
// regs_header.svh : C header against the RTL map, and a driver through it
// =============================================================================

  import "DPI-C" function int bvr_header_count();
  import "DPI-C" function string bvr_header_name(input int index);
  import "DPI-C" function int bvr_header_value(input int index);
  import "DPI-C" function int bvr_header_find(input string name);
  import "DPI-C" function int bvr_sw_build(input int rails);
  import "DPI-C" function void bvr_sw_op(input int rails, input int index, output int kind,
                                         output int addr, output int data, output int mask,
                                         output int limit);
  import "DPI-C" function int bvr_sw_result(input int rails, input int index, input int rdata,
                                            input int slverr);

  localparam int OP_WRITE = 0;
  localparam int OP_READ = 1;
  localparam int OP_ERROR_WRITE = 2;
  localparam int OP_ERROR_READ = 3;
  localparam int OP_POLL = 4;
  localparam int OP_PERIODS = 5;

  // ---------------------------------------------------------------------------
  // Header names and their RTL values
  // ---------------------------------------------------------------------------
  logic [31:0] rtl_view[string];

  function automatic logic [31:0] field(int lsb, int width);
    return 32'(((64'd1 << width) - 64'd1) << lsb);
  endfunction

  function automatic logic [31:0] bit_at(int index);
    return 32'd1 << index;
  endfunction

  function automatic logic [31:0] build_word(int rails);
    int rail_a = (rails > 1) ? 4 : BVR_PHASES;
    return 32'((BVR_PHASES << BVR_BUILD_PHASES_LSB) | (rails << BVR_BUILD_RAILS_LSB) |
               (rail_a << BVR_BUILD_RAIL_A_LSB) | ((BVR_PHASES - rail_a) << BVR_BUILD_RAIL_B_LSB));
  endfunction

  // Shift and in-place mask of one header field
  function automatic void view_field(string name, int lsb, int width);
    /*verilator no_inline_task*/
    rtl_view[{name, "_SHIFT"}] = 32'(lsb);
    rtl_view[{name, "_MASK"}]  = field(lsb, width);
  endfunction

  function automatic void fill_rtl_view();
    /*verilator no_inline_task*/
    // Global addresses
    rtl_view["BVR_REG_ID"]            = 32'(BVR_REG_ID);
    rtl_view["BVR_REG_BUILD"]         = 32'(BVR_REG_BUILD);
    rtl_view["BVR_REG_CTRL"]          = 32'(BVR_REG_CTRL);
    rtl_view["BVR_REG_STATUS"]        = 32'(BVR_REG_STATUS);
    rtl_view["BVR_REG_IRQ_STATUS"]    = 32'(BVR_REG_IRQ_STATUS);
    rtl_view["BVR_REG_IRQ_ENABLE"]    = 32'(BVR_REG_IRQ_ENABLE);
    rtl_view["BVR_REG_FAULT0"]        = 32'(BVR_REG_FAULT0);
    rtl_view["BVR_REG_FAULT1"]        = 32'(BVR_REG_FAULT1);
    rtl_view["BVR_REG_COMMIT"]        = 32'(BVR_REG_COMMIT);
    rtl_view["BVR_REG_CNT_CLEAR"]     = 32'(BVR_REG_CNT_CLEAR);
    rtl_view["BVR_REG_PWM_CFG"]       = 32'(BVR_REG_PWM_CFG);
    rtl_view["BVR_REG_COMP_CLAMP"]    = 32'(BVR_REG_COMP_CLAMP);
    rtl_view["BVR_REG_PROT_OC"]       = 32'(BVR_REG_PROT_OC);
    rtl_view["BVR_REG_PROT_VOLT"]     = 32'(BVR_REG_PROT_VOLT);
    rtl_view["BVR_REG_SHARE"]         = 32'(BVR_REG_SHARE);
    rtl_view["BVR_REG_DT_CFG"]        = 32'(BVR_REG_DT_CFG);
    rtl_view["BVR_REG_FE_ERR_CFG"]    = 32'(BVR_REG_FE_ERR_CFG);
    rtl_view["BVR_REG_FE_ERR_FROZEN"] = 32'(BVR_REG_FE_ERR_FROZEN);
    rtl_view["BVR_REG_OPT_CTRL"]      = 32'(BVR_REG_OPT_CTRL);
    rtl_view["BVR_REG_OPT_SETTLE"]    = 32'(BVR_REG_OPT_SETTLE);
    rtl_view["BVR_REG_PE_CFG"]        = 32'(BVR_REG_PE_CFG);
    rtl_view["BVR_REG_PE_VAR_INIT"]   = 32'(BVR_REG_PE_VAR_INIT);
    rtl_view["BVR_REG_PE_LIMITS"]     = 32'(BVR_REG_PE_LIMITS);
    rtl_view["BVR_REG_LEARN_SEL"]     = 32'(BVR_REG_LEARN_SEL);
    rtl_view["BVR_REG_LEARN"]         = 32'(BVR_REG_LEARN);
    rtl_view["BVR_REG_OPT_STATUS"]    = 32'(BVR_REG_OPT_STATUS);
    rtl_view["BVR_REG_OPT_DECISIONS"] = 32'(BVR_REG_OPT_DECISIONS);
    rtl_view["BVR_REG_PE_DP"]         = 32'(BVR_REG_PE_DP);
    rtl_view["BVR_REG_PE_Z"]          = 32'(BVR_REG_PE_Z);
    rtl_view["BVR_REG_PE_VAR_LO"]     = 32'(BVR_REG_PE_VAR_LO);
    rtl_view["BVR_REG_PE_VAR_HI"]     = 32'(BVR_REG_PE_VAR_HI);
    rtl_view["BVR_REG_PE_STATUS"]     = 32'(BVR_REG_PE_STATUS);
    rtl_view["BVR_REG_PHASE_STATE"]   = 32'(BVR_REG_PHASE_STATE);
    rtl_view["BVR_REG_OPT_POOL"]      = 32'(BVR_REG_OPT_POOL);
    rtl_view["BVR_REG_PE_CONTRAST"]   = 32'(BVR_REG_PE_CONTRAST);
    rtl_view["BVR_REG_PE_SUM"]        = 32'(BVR_REG_PE_SUM);
    rtl_view["BVR_REG_PE_LOADC"]      = 32'(BVR_REG_PE_LOADC);
    rtl_view["BVR_REG_PE_PAIR"]       = 32'(BVR_REG_PE_PAIR);
    rtl_view["BVR_REG_PE_OFFS0"]      = 32'(BVR_REG_PE_OFFS0);
    rtl_view["BVR_REG_PE_OFFS1"]      = 32'(BVR_REG_PE_OFFS1);
    rtl_view["BVR_REG_PE_PAIRC"]      = 32'(BVR_REG_PE_PAIRC);
    rtl_view["BVR_REG_PE_PAIRO"]      = 32'(BVR_REG_PE_PAIRO);
    rtl_view["BVR_REG_PE_VARD_LO"]    = 32'(BVR_REG_PE_VARD_LO);
    rtl_view["BVR_REG_PE_VARD_HI"]    = 32'(BVR_REG_PE_VARD_HI);
    rtl_view["BVR_REG_PE_D"]          = 32'(BVR_REG_PE_D);

    // Rail, phase and counter addresses
    rtl_view["BVR_REG_RAIL_BASE"]      = 32'(BVR_REG_RAIL_BASE);
    rtl_view["BVR_REG_RAIL_STRIDE"]    = 32'(BVR_REG_RAIL_STRIDE);
    rtl_view["BVR_RREG_VSET"]          = 32'(BVR_RREG_VSET);
    rtl_view["BVR_RREG_SHED"]          = 32'(BVR_RREG_SHED);
    rtl_view["BVR_RREG_SHED_THR"]      = 32'(BVR_RREG_SHED_THR);
    rtl_view["BVR_RREG_ERR_BAND"]      = 32'(BVR_RREG_ERR_BAND);
    rtl_view["BVR_RREG_COEF01"]        = 32'(BVR_RREG_COEF01);
    rtl_view["BVR_RREG_COEF23"]        = 32'(BVR_RREG_COEF23);
    rtl_view["BVR_RREG_COEF45"]        = 32'(BVR_RREG_COEF45);
    rtl_view["BVR_RREG_COEF_SHIFT"]    = 32'(BVR_RREG_COEF_SHIFT);
    rtl_view["BVR_RREG_BAND_THR01"]    = 32'(BVR_RREG_BAND_THR01);
    rtl_view["BVR_RREG_BAND_THR2H"]    = 32'(BVR_RREG_BAND_THR2H);
    rtl_view["BVR_RREG_DUTY"]          = 32'(BVR_RREG_DUTY);
    rtl_view["BVR_RREG_IRAIL"]         = 32'(BVR_RREG_IRAIL);
    rtl_view["BVR_REG_DT_LIVE_BASE"]   = 32'(BVR_REG_DT_LIVE);
    rtl_view["BVR_REG_DT_CMD_BASE"]    = 32'(BVR_REG_DT_CMD);
    rtl_view["BVR_REG_FLOOR_BASE"]     = 32'(BVR_REG_FLOOR);
    rtl_view["BVR_REG_DT_TABLE_BASE"]  = 32'(BVR_REG_DT_TABLE);
    rtl_view["BVR_REG_REJ_CNT_BASE"]   = 32'(BVR_REG_REJ_CNT);
    rtl_view["BVR_REG_OC_CNT"]         = 32'(BVR_REG_OC_CNT);
    rtl_view["BVR_REG_SHOOT_CNT_BASE"] = 32'(BVR_REG_SHOOT_CNT);
    rtl_view["BVR_REG_FE_RANGE_BASE"]  = 32'(BVR_REG_FE_RANGE);
    rtl_view["BVR_REG_FE_CHAN_BASE"]   = 32'(BVR_REG_FE_CHAN);

    // Block constants
    rtl_view["BVR_PHASES"]       = 32'(BVR_PHASES);
    rtl_view["BVR_BANDS"]        = 32'(BVR_BANDS);
    rtl_view["BVR_REJ_CHANNELS"] = 32'(BVR_REJ_CHANNELS);
    rtl_view["BVR_REJ_CH_VIN"]   = 32'(BVR_ERR_CHANNELS + BVR_PHASES);
    rtl_view["BVR_REJ_CH_IIN"]   = 32'(BVR_ERR_CHANNELS + BVR_PHASES + 1);
    rtl_view["BVR_ID_VALUE"]     = BVR_ID_VALUE;
    rtl_view["BVR_DT_MAX"]       = 32'(BVR_DT_MAX);

    // Identification and control
    view_field("BVR_BUILD_PHASES", BVR_BUILD_PHASES_LSB, 4);
    view_field("BVR_BUILD_RAILS", BVR_BUILD_RAILS_LSB, 4);
    view_field("BVR_BUILD_RAIL_A", BVR_BUILD_RAIL_A_LSB, 4);
    view_field("BVR_BUILD_RAIL_B", BVR_BUILD_RAIL_B_LSB, 4);
    rtl_view["BVR_BUILD_6P"]              = build_word(1);
    rtl_view["BVR_BUILD_4P2"]             = build_word(2);
    rtl_view["BVR_CTRL_RAIL_EN_SHIFT"]    = 32'(BVR_CTRL_RAIL_EN_LSB);
    rtl_view["BVR_CTRL_RAIL_EN_MASK"]     = BVR_MASK_CTRL;
    rtl_view["BVR_STATUS_UPDATE_PENDING"] = bit_at(BVR_STATUS_UPDATE_PENDING);

    // States, interrupt sources and fault causes
    rtl_view["BVR_RAIL_OFF"]         = 32'(BVR_RAIL_OFF);
    rtl_view["BVR_RAIL_SOFT_START"]  = 32'(BVR_RAIL_SOFT_START);
    rtl_view["BVR_RAIL_REGULATE"]    = 32'(BVR_RAIL_REGULATE);
    rtl_view["BVR_RAIL_FAULT"]       = 32'(BVR_RAIL_FAULT);
    rtl_view["BVR_IRQ_FAULT0"]       = bit_at(BVR_IRQ_FAULT0);
    rtl_view["BVR_IRQ_FAULT1"]       = bit_at(BVR_IRQ_FAULT1);
    rtl_view["BVR_IRQ_SHOOT"]        = bit_at(BVR_IRQ_SHOOT);
    rtl_view["BVR_IRQ_OC_CUT"]       = bit_at(BVR_IRQ_OC_CUT);
    rtl_view["BVR_IRQ_REJECT"]       = bit_at(BVR_IRQ_REJECT);
    rtl_view["BVR_IRQ_STALLED"]      = bit_at(BVR_IRQ_STALLED);
    rtl_view["BVR_IRQ_ALL"]          = BVR_MASK_IRQ;
    rtl_view["BVR_FAULT_OC"]         = bit_at(BVR_FLT_OC);
    rtl_view["BVR_FAULT_OV"]         = bit_at(BVR_FLT_OV);
    rtl_view["BVR_FAULT_UV"]         = bit_at(BVR_FLT_UV);
    rtl_view["BVR_FAULT_STAGE"]      = bit_at(BVR_FLT_STAGE);
    rtl_view["BVR_FAULT_ERR_STALE"]  = bit_at(BVR_FLT_ERR_STALE);
    rtl_view["BVR_FAULT_ERR_FROZEN"] = bit_at(BVR_FLT_ERR_FROZEN);
    rtl_view["BVR_FAULT_SHOOT"]      = bit_at(BVR_FLT_SHOOT);
    rtl_view["BVR_FAULT_ALL"]        = BVR_MASK_FAULT;
    rtl_view["BVR_CNT_CLEAR_ALL"]    = BVR_MASK_CNT_CLEAR;

    // Configuration fields
    view_field("BVR_PWM_MIN_PULSE", BVR_PWM_MIN_PULSE_LSB, BVR_BYTE_FIELD_W);
    view_field("BVR_PWM_ERR_ADV", BVR_PWM_ERR_ADV_LSB, BVR_BYTE_FIELD_W);
    view_field("BVR_PWM_IPH_LEAD", BVR_PWM_IPH_LEAD_LSB, BVR_BYTE_FIELD_W);
    view_field("BVR_CLAMP_UMIN", BVR_CLAMP_UMIN_LSB, BVR_DUTY_W);
    view_field("BVR_CLAMP_UMAX", BVR_CLAMP_UMAX_LSB, BVR_DUTY_W);
    view_field("BVR_OC_LIMIT", BVR_OC_LIMIT_LSB, BVR_IPH_W);
    view_field("BVR_OC_PERSIST", BVR_OC_PERSIST_LSB, BVR_NIBBLE_FIELD_W);
    view_field("BVR_VOLT_OV_THR", BVR_VOLT_OV_THR_LSB, BVR_ERR_W);
    view_field("BVR_VOLT_UV_THR", BVR_VOLT_UV_THR_LSB, BVR_ERR_W);
    view_field("BVR_VOLT_UV_COUNT", BVR_VOLT_UV_COUNT_LSB, BVR_BYTE_FIELD_W);
    view_field("BVR_SHARE_SHIFT", BVR_SHARE_SHIFT_LSB, BVR_NIBBLE_FIELD_W);
    view_field("BVR_SHARE_PSHIFT", BVR_SHARE_PSHIFT_LSB, BVR_NIBBLE_FIELD_W);
    view_field("BVR_SHARE_TRIM_LIMIT", BVR_SHARE_TRIM_LIMIT_LSB, BVR_TRIM_W);
    view_field("BVR_DT_CFG_BACKOFF", BVR_BACKOFF_LSB, BVR_DT_W);
    view_field("BVR_FE_ERR_MIN", BVR_FE_MIN_LSB, BVR_ERR_W);
    view_field("BVR_FE_ERR_MAX", BVR_FE_MAX_LSB, BVR_ERR_W);
    view_field("BVR_FE_IPH_MIN", BVR_FE_MIN_LSB, BVR_IPH_W);
    view_field("BVR_FE_IPH_MAX", BVR_FE_MAX_LSB, BVR_IPH_W);
    view_field("BVR_FE_VI_MIN", BVR_FE_MIN_LSB, BVR_VIN_W);
    view_field("BVR_FE_VI_MAX", BVR_FE_MAX_LSB, BVR_VIN_W);
    rtl_view["BVR_FE_MEDIAN"] = bit_at(BVR_FE_MEDIAN_LSB);
    view_field("BVR_FE_STUCK", BVR_FE_STUCK_LSB, BVR_BYTE_FIELD_W);
    view_field("BVR_FE_STALE", BVR_FE_STALE_LSB, BVR_BYTE_FIELD_W);
    view_field("BVR_FE_SOFT_SHIFT", BVR_FE_SOFT_SHIFT_LSB, BVR_FE_SOFT_SHIFT_W);
    view_field("BVR_FE_FROZEN", BVR_FE_FROZEN_LSB, BVR_CNT16_W);
    view_field("BVR_VSET_TARGET", BVR_VSET_TARGET_LSB, BVR_VSET_W);
    view_field("BVR_VSET_SLEW", BVR_VSET_SLEW_LSB, BVR_BYTE_FIELD_W);
    view_field("BVR_SHED_FORCE_N", BVR_SHED_FORCE_N_LSB, BVR_NACT_W);
    rtl_view["BVR_SHED_AUTO"] = bit_at(BVR_SHED_AUTO_LSB);
    view_field("BVR_SHED_DWELL", BVR_SHED_DWELL_LSB, BVR_BYTE_FIELD_W);
    view_field("BVR_SHED_ADD_THR", BVR_SHED_ADD_THR_LSB, BVR_SHED_THR_W);
    view_field("BVR_SHED_SHED_THR", BVR_SHED_SHED_THR_LSB, BVR_SHED_THR_W);
    view_field("BVR_ERR_BAND", BVR_ERR_BAND_LSB, BVR_BYTE_FIELD_W);
    view_field("BVR_COEF_LO", BVR_COEF_LO_LSB, BVR_COEF_W);
    view_field("BVR_COEF_HI", BVR_COEF_HI_LSB, BVR_COEF_W);
    view_field("BVR_COEF_SHIFT", BVR_COEF_SHIFT_LSB, BVR_SHIFT_W);
    view_field("BVR_BAND_THR1", BVR_BAND_THR1_LSB, BVR_IRAIL_W);
    view_field("BVR_BAND_THR2", BVR_BAND_THR2_LSB, BVR_IRAIL_W);
    view_field("BVR_BAND_THR3", BVR_BAND_THR3_LSB, BVR_IRAIL_W);
    view_field("BVR_BAND_HYST", BVR_BAND_HYST_LSB, BVR_IRAIL_W);
    view_field("BVR_DUTY_CMD", BVR_DUTY_CMD_LSB, BVR_DUTY_W);
    view_field("BVR_DUTY_BAND", BVR_DUTY_BAND_LSB, $clog2(BVR_BANDS));
    view_field("BVR_IRAIL", BVR_IRAIL_LSB, BVR_IRAIL_W);
    view_field("BVR_DT_LH", BVR_DT_LH_LSB, BVR_DT_W);
    view_field("BVR_DT_HL", BVR_DT_HL_LSB, BVR_DT_W);
    view_field("BVR_DT_FLOOR_LH", BVR_DT_FLOOR_LH_LSB, BVR_DT_W);
    view_field("BVR_DT_FLOOR_HL", BVR_DT_FLOOR_HL_LSB, BVR_DT_W);
    rtl_view["BVR_COUNT_MASK"] = field(BVR_COUNT_LSB, BVR_CNT16_W);

    // Optimizer and estimator fields
    rtl_view["BVR_OPT_EN"] = bit_at(BVR_OPT_EN_LSB);
    view_field("BVR_OPT_CONV_R", BVR_OPT_CONV_LSB, BVR_BYTE_FIELD_W);
    view_field("BVR_OPT_START_STEP", BVR_OPT_STEP_LSB, BVR_DT_W);
    view_field("BVR_OPT_MAX_STEP", BVR_OPT_STEP_MAX_LSB, BVR_DT_W);
    view_field("BVR_OPT_SETTLE", BVR_OPT_SETTLE_LSB, BVR_OPT_SETTLE_W);
    view_field("BVR_PE_WIN", BVR_PE_WIN_LSB, BVR_PE_WIN_W);
    view_field("BVR_PE_SETTLE", BVR_PE_SETTLE_LSB, BVR_BYTE_FIELD_W);
    view_field("BVR_PE_VAR_SHIFT", BVR_PE_VAR_SHIFT_LSB, BVR_NIBBLE_FIELD_W);
    view_field("BVR_PE_K", BVR_PE_K_LSB, BVR_BYTE_FIELD_W);
    view_field("BVR_PE_REJ_LIMIT", BVR_PE_REJ_LIMIT_LSB, BVR_PE_REJ_LIMIT_W);
    view_field("BVR_PE_LOAD_DELTA", BVR_PE_LOAD_DELTA_LSB, BVR_PE_LOAD_DELTA_W);
    view_field("BVR_OPT_PAIRS", BVR_OPT_PAIRS_LSB, BVR_NIBBLE_FIELD_W);
    view_field("BVR_OPT_PAIRS_MAX", BVR_OPT_PAIRS_MAX_LSB, BVR_NIBBLE_FIELD_W);
    view_field("BVR_OPT_TRIM_MAX_STEP", BVR_OPT_TRIM_MAX_LSB, BVR_DT_W);
    view_field("BVR_OPT_RERUNS", BVR_OPT_RERUNS_LSB, BVR_NIBBLE_FIELD_W);
    view_field("BVR_PE_CONTRAST_LIMIT", BVR_PE_LOADC_LIM_LSB, BVR_PE_LOADC_LIM_W);
    view_field("BVR_PE_PAIR_LIMIT", BVR_PE_PAIR_LIMIT_LSB, BVR_PE_LOADC_LIM_W);
    view_field("BVR_PE_OFFS_SHIFT", BVR_PE_OFFS_SHIFT_LSB, BVR_NIBBLE_FIELD_W);
    view_field("BVR_PE_OFFS_LH", 0, BVR_PE_OFFS_W);
    view_field("BVR_PE_OFFS_HL", BVR_PE_OFFS_HL_LSB, BVR_PE_OFFS_W);
    view_field("BVR_LEARN_SEL_PHASE", BVR_LEARN_SEL_PHASE_LSB, $clog2(BVR_PHASES));
    view_field("BVR_LEARN_SEL_BAND", BVR_LEARN_SEL_BAND_LSB, $clog2(BVR_BANDS));
    view_field("BVR_LEARN_LH", BVR_LEARN_LH_LSB, BVR_DT_W);
    view_field("BVR_LEARN_HL", BVR_LEARN_HL_LSB, BVR_DT_W);
    rtl_view["BVR_LEARN_LH_VALID"] = bit_at(BVR_LEARN_LH_VALID);
    rtl_view["BVR_LEARN_HL_VALID"] = bit_at(BVR_LEARN_HL_VALID);
    view_field("BVR_OPT_GROUP", BVR_OPT_GROUP_LSB, BVR_OPT_GROUP_W);
    view_field("BVR_OPT_STEP", BVR_OPT_CUR_STEP_LSB, BVR_DT_W);
    view_field("BVR_OPT_DECISIONS", BVR_OPT_DECISIONS_LSB, BVR_CNT16_W);
    view_field("BVR_OPT_DROPS", BVR_OPT_DROPS_LSB, BVR_CNT16_W);

    // PE_VAR_HI holds V from bit 32 up, placed at bit 0 of the register
    view_field("BVR_PE_VAR_HI", 0, BVR_PE_VAR_W - BVR_PE_VAR_HI_LSB);
    view_field("BVR_PE_VERDICT", BVR_PE_VERDICT_LSB, BVR_VERDICT_W);
    rtl_view["BVR_PE_VERDICT_NONE"]   = 32'd0;
    rtl_view["BVR_PE_VERDICT_B"]      = 32'd1;
    rtl_view["BVR_PE_VERDICT_A"]      = 32'd2;
    rtl_view["BVR_PE_GROUP_FLAGGED"]  = bit_at(BVR_PE_GROUP_FLAG);
    rtl_view["BVR_PE_BUSY"]           = bit_at(BVR_PE_BUSY);
    rtl_view["BVR_PE_WINDOW_FLAGGED"] = bit_at(BVR_PE_WIN_FLAG);
    rtl_view["BVR_PE_ORDER_BAAB"]     = bit_at(BVR_PE_ORDER);
    rtl_view["BVR_PE_LEAD_IN"]        = bit_at(BVR_PE_LEAD);
    rtl_view["BVR_PE_PAIR_DONE"]      = bit_at(BVR_PE_PAIR);
    view_field("BVR_PE_POOL_N", BVR_PE_POOL_N_LSB, BVR_PE_POOL_W);
    view_field("BVR_PE_GROUPS", BVR_PE_GROUPS_LSB, BVR_PE_POOL_W);
    rtl_view["BVR_PE_PAIR_FLAGGED"]   = bit_at(BVR_PE_PAIR_FLAG);

    // Gate states
    rtl_view["BVR_PH_OFF"]     = 32'(BVR_PH_OFF);
    rtl_view["BVR_PH_LS_ON"]   = 32'(BVR_PH_LS_ON);
    rtl_view["BVR_PH_DEAD_LH"] = 32'(BVR_PH_DEAD_LH);
    rtl_view["BVR_PH_HS_ON"]   = 32'(BVR_PH_HS_ON);
    rtl_view["BVR_PH_DEAD_HL"] = 32'(BVR_PH_DEAD_HL);

    // Reset words
    rtl_view["BVR_CTRL_RESET_6P"]       = BVR_RESET_CTRL & 32'h1;
    rtl_view["BVR_CTRL_RESET_4P2"]      = BVR_RESET_CTRL & 32'h3;
    rtl_view["BVR_PWM_CFG_RESET"]       = BVR_RESET_PWM_CFG;
    rtl_view["BVR_COMP_CLAMP_RESET"]    = BVR_RESET_COMP_CLAMP;
    rtl_view["BVR_PROT_OC_RESET"]       = BVR_RESET_PROT_OC;
    rtl_view["BVR_PROT_VOLT_RESET"]     = BVR_RESET_PROT_VOLT;
    rtl_view["BVR_SHARE_RESET"]         = BVR_RESET_SHARE;
    rtl_view["BVR_DT_CFG_RESET"]        = BVR_RESET_DT_CFG;
    rtl_view["BVR_FE_ERR_CFG_RESET"]    = BVR_RESET_FE_ERR_CFG;
    rtl_view["BVR_FE_ERR_FROZEN_RESET"] = BVR_RESET_FE_FROZEN;
    rtl_view["BVR_FE_ERR_RANGE_RESET"]  = BVR_RESET_FE_ERR_RANGE;
    rtl_view["BVR_FE_IPH_RANGE_RESET"]  = BVR_RESET_FE_IPH_RANGE;
    rtl_view["BVR_FE_VI_RANGE_RESET"]   = BVR_RESET_FE_VI_RANGE;
    rtl_view["BVR_FE_ERR_CHAN_RESET"]   = BVR_RESET_FE_ERR_CHAN;
    rtl_view["BVR_FE_IPH_CHAN_RESET"]   = BVR_RESET_FE_IPH_CHAN;
    rtl_view["BVR_FE_VIN_CHAN_RESET"]   = BVR_RESET_FE_VIN_CHAN;
    rtl_view["BVR_FE_IIN_CHAN_RESET"]   = BVR_RESET_FE_IIN_CHAN;
    rtl_view["BVR_VSET_RESET"]          = BVR_RESET_VSET;
    rtl_view["BVR_SHED_RESET"]          = BVR_RESET_SHED;
    rtl_view["BVR_SHED_THR_RESET"]      = BVR_RESET_SHED_THR;
    rtl_view["BVR_ERR_BAND_RESET"]      = BVR_RESET_ERR_BAND;
    rtl_view["BVR_COEF01_RESET_6P"]     = BVR_RST_BANK_6P[31:0];
    rtl_view["BVR_COEF23_RESET_6P"]     = BVR_RST_BANK_6P[63:32];
    rtl_view["BVR_COEF45_RESET_6P"]     = BVR_RST_BANK_6P[95:64];
    rtl_view["BVR_COEF_SHIFT_RESET_6P"] = {27'd0, BVR_RST_BANK_6P[100:96]};
    rtl_view["BVR_COEF01_RESET_4P"]     = BVR_RST_BANK_4P[31:0];
    rtl_view["BVR_COEF23_RESET_4P"]     = BVR_RST_BANK_4P[63:32];
    rtl_view["BVR_COEF45_RESET_4P"]     = BVR_RST_BANK_4P[95:64];
    rtl_view["BVR_COEF_SHIFT_RESET_4P"] = {27'd0, BVR_RST_BANK_4P[100:96]};
    rtl_view["BVR_COEF01_RESET_2P"]     = BVR_RST_BANK_2P[31:0];
    rtl_view["BVR_COEF23_RESET_2P"]     = BVR_RST_BANK_2P[63:32];
    rtl_view["BVR_COEF45_RESET_2P"]     = BVR_RST_BANK_2P[95:64];
    rtl_view["BVR_COEF_SHIFT_RESET_2P"] = {27'd0, BVR_RST_BANK_2P[100:96]};
    rtl_view["BVR_BAND_THR01_RESET"]    = BVR_RESET_BAND_THR01;
    rtl_view["BVR_BAND_THR2H_RESET"]    = BVR_RESET_BAND_THR2H;
    rtl_view["BVR_DT_LIVE_RESET"]       = BVR_RESET_DT_PAIR;
    rtl_view["BVR_DT_CMD_RESET"]        = BVR_RESET_DT_PAIR;
    rtl_view["BVR_FLOOR_RESET"]         = BVR_RESET_FLOOR;
    rtl_view["BVR_DT_TABLE_RESET"]      = BVR_RESET_DT_PAIR;
    rtl_view["BVR_OPT_CTRL_RESET"]      = BVR_RESET_OPT_CTRL;
    rtl_view["BVR_OPT_SETTLE_RESET"]    = BVR_RESET_OPT_SETTLE;
    rtl_view["BVR_PE_CFG_RESET"]        = BVR_RESET_PE_CFG;
    rtl_view["BVR_PE_VAR_INIT_RESET"]   = BVR_RESET_PE_VAR_INIT;
    rtl_view["BVR_PE_LIMITS_RESET"]     = BVR_RESET_PE_LIMITS;
    rtl_view["BVR_LEARN_SEL_RESET"]     = BVR_RESET_LEARN_SEL;
    rtl_view["BVR_OPT_POOL_RESET"]      = BVR_RESET_OPT_POOL;
    rtl_view["BVR_PE_CONTRAST_RESET"]   = BVR_RESET_PE_CONTRAST;
    rtl_view["BVR_PE_PAIR_RESET"]       = BVR_RESET_PE_PAIR;
  endfunction

  // ---------------------------------------------------------------------------
  // Header test
  // ---------------------------------------------------------------------------
  // Every constant of the C table against the RTL, every RTL name in the C
  // table, and every object-like macro of the header text in the C table.
  task automatic test_header_map();
    /*verilator no_inline_task*/
    int    file;
    int    lines = 0;
    int    defines = 0;
    string text;
    string name;

    fill_rtl_view();
    for (int index = 0; index < bvr_header_count(); index++) begin
      name = bvr_header_name(index);
      if (!rtl_view.exists(name)) check(0, $sformatf("header %s has no RTL counterpart", name));
      else
        check(rtl_view[name] === 32'(bvr_header_value(index)),
              $sformatf("header %s = 0x%08h, RTL 0x%08h", name, bvr_header_value(index),
                        rtl_view[name]));
    end
    foreach (rtl_view[key]) check(bvr_header_find(key) >= 0, {"header lacks ", key});

    file = $fopen("sw/bvr_regs.h", "r");
    check(file != 0, "sw/bvr_regs.h not found from the run folder");
    if (file != 0) begin
      while (!$feof(file)) begin
        if ($fgets(text, file) == 0) break;
        lines++;
        if ($sscanf(text, "#define %s", name) == 1 && name.len() > 4 &&
            name.substr(0, 3) == "BVR_") begin
          // Function-like macros carry their parameter list in the token
          bit function_like = 1'b0;
          for (int c = 0; c < name.len(); c++) if (name[c] == "(") function_like = 1'b1;
          if (!function_like && name != "BVR_REGS_H") begin
            defines++;
            check(bvr_header_find(name) >= 0, {"C table lacks header macro ", name});
          end
        end
      end
      $fclose(file);
    end
    check(defines == bvr_header_count(),
          $sformatf("%0d object-like macros in the header, %0d in the C table", defines,
                    bvr_header_count()));
    $display("regs %0d-rail: %0d header constants compared, %0d header lines read", RAILS,
             bvr_header_count(), lines);
  endtask

  // ---------------------------------------------------------------------------
  // Driver through the header
  // ---------------------------------------------------------------------------
  // The compensator answers an armed commit in the next cycle
  always @(posedge clk) commit_auto <= commit & ~commit_auto & {RAILS{commit_answer}};

  task automatic test_sw_program();
    /*verilator no_inline_task*/
    int          ops;
    int          kind;
    int          addr;
    int          data;
    int          mask;
    int          limit;
    int          failures = 0;
    logic [31:0] rdata;
    bit          slverr;
    access_e     access;
    logic [31:0] reset;
    logic [31:0] field_mask;

    commit_answer = 1'b1;
    ops = bvr_sw_build(RAILS);
    check(ops > 0, $sformatf("driver program holds %0d accesses", ops));
    for (int index = 0; index < ops; index++) begin
      bvr_sw_op(RAILS, index, kind, addr, data, mask, limit);
      case (kind)
        OP_WRITE, OP_ERROR_WRITE: begin
          apb_xfer(1'b1, 12'(addr), 32'(data), 4'hF, rdata, slverr);
          if (!slverr) begin
            spec(12'(addr), access, reset, field_mask);
            if (access == RW || access == RWI)
              model[12'(addr)] = merge(12'(addr), shadow(12'(addr)), 32'(data), 4'hF, field_mask);
          end
        end
        OP_PERIODS: begin
          repeat (limit) period_strobe();
          check_live("driver program after the boundary");
        end
        OP_POLL: begin
          for (int attempt = 0; attempt <= limit; attempt++) begin
            apb_xfer(1'b0, 12'(addr), '0, '0, rdata, slverr);
            if (slverr || (rdata & 32'(mask)) == 32'(data)) break;
            period_strobe();
            repeat (4) @(negedge clk);
          end
        end
        default: apb_xfer(1'b0, 12'(addr), '0, '0, rdata, slverr);
      endcase
      failures += bvr_sw_result(RAILS, index, int'(rdata), int'(slverr));
    end
    check(failures == 0, $sformatf("%0d driver accesses returned other values than the header's",
                                   failures));
    check(rail_en === {RAILS{1'b1}}, "rails not enabled by the driver");
    check_direct("driver program");
    commit_answer = 1'b0;
  endtask
