/* =============================================================================
 * regs_sw.c : register programming through the C header, DPI-C side
 * ============================================================================= */

#include <stdio.h>
#include <string.h>

#include "bvr_regs.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Header constants
 * ----------------------------------------------------------------------------- */
/* Every object-like macro of the header, so the testbench can compare each one
 * with the RTL include files. The testbench also scans the header text and
 * fails on a macro missing here. */
#define CONSTANT(name) {#name, (uint32_t)(name)}

static const struct {
  const char *name;
  uint32_t value;
} header_constants[] = {
    CONSTANT(BVR_REG_ID),
    CONSTANT(BVR_REG_BUILD),
    CONSTANT(BVR_REG_CTRL),
    CONSTANT(BVR_REG_STATUS),
    CONSTANT(BVR_REG_IRQ_STATUS),
    CONSTANT(BVR_REG_IRQ_ENABLE),
    CONSTANT(BVR_REG_FAULT0),
    CONSTANT(BVR_REG_FAULT1),
    CONSTANT(BVR_REG_COMMIT),
    CONSTANT(BVR_REG_CNT_CLEAR),
    CONSTANT(BVR_REG_PWM_CFG),
    CONSTANT(BVR_REG_COMP_CLAMP),
    CONSTANT(BVR_REG_PROT_OC),
    CONSTANT(BVR_REG_PROT_VOLT),
    CONSTANT(BVR_REG_SHARE),
    CONSTANT(BVR_REG_DT_CFG),
    CONSTANT(BVR_REG_FE_ERR_CFG),
    CONSTANT(BVR_REG_FE_ERR_FROZEN),
    CONSTANT(BVR_REG_OPT_CTRL),
    CONSTANT(BVR_REG_OPT_SETTLE),
    CONSTANT(BVR_REG_PE_CFG),
    CONSTANT(BVR_REG_PE_VAR_INIT),
    CONSTANT(BVR_REG_PE_LIMITS),
    CONSTANT(BVR_REG_LEARN_SEL),
    CONSTANT(BVR_REG_LEARN),
    CONSTANT(BVR_REG_OPT_STATUS),
    CONSTANT(BVR_REG_OPT_DECISIONS),
    CONSTANT(BVR_REG_PE_DP),
    CONSTANT(BVR_REG_PE_Z),
    CONSTANT(BVR_REG_PE_VAR_LO),
    CONSTANT(BVR_REG_PE_VAR_HI),
    CONSTANT(BVR_REG_PE_STATUS),
    CONSTANT(BVR_REG_PHASE_STATE),
    CONSTANT(BVR_REG_OPT_POOL),
    CONSTANT(BVR_REG_PE_CONTRAST),
    CONSTANT(BVR_REG_PE_SUM),
    CONSTANT(BVR_REG_PE_LOADC),
    CONSTANT(BVR_REG_PE_PAIR),
    CONSTANT(BVR_REG_PE_OFFS0),
    CONSTANT(BVR_REG_PE_OFFS1),
    CONSTANT(BVR_REG_PE_PAIRC),
    CONSTANT(BVR_REG_PE_PAIRO),
    CONSTANT(BVR_REG_PE_VARD_LO),
    CONSTANT(BVR_REG_PE_VARD_HI),
    CONSTANT(BVR_REG_PE_D),
    CONSTANT(BVR_REG_RAIL_BASE),
    CONSTANT(BVR_REG_RAIL_STRIDE),
    CONSTANT(BVR_RREG_VSET),
    CONSTANT(BVR_RREG_SHED),
    CONSTANT(BVR_RREG_SHED_THR),
    CONSTANT(BVR_RREG_ERR_BAND),
    CONSTANT(BVR_RREG_COEF01),
    CONSTANT(BVR_RREG_COEF23),
    CONSTANT(BVR_RREG_COEF45),
    CONSTANT(BVR_RREG_COEF_SHIFT),
    CONSTANT(BVR_RREG_BAND_THR01),
    CONSTANT(BVR_RREG_BAND_THR2H),
    CONSTANT(BVR_RREG_DUTY),
    CONSTANT(BVR_RREG_IRAIL),
    CONSTANT(BVR_REG_DT_LIVE_BASE),
    CONSTANT(BVR_REG_DT_CMD_BASE),
    CONSTANT(BVR_REG_FLOOR_BASE),
    CONSTANT(BVR_REG_DT_TABLE_BASE),
    CONSTANT(BVR_REG_REJ_CNT_BASE),
    CONSTANT(BVR_REG_OC_CNT),
    CONSTANT(BVR_REG_SHOOT_CNT_BASE),
    CONSTANT(BVR_REG_FE_RANGE_BASE),
    CONSTANT(BVR_REG_FE_CHAN_BASE),
    CONSTANT(BVR_PHASES),
    CONSTANT(BVR_BANDS),
    CONSTANT(BVR_REJ_CHANNELS),
    CONSTANT(BVR_REJ_CH_VIN),
    CONSTANT(BVR_REJ_CH_IIN),
    CONSTANT(BVR_ID_VALUE),
    CONSTANT(BVR_BUILD_PHASES_SHIFT),
    CONSTANT(BVR_BUILD_PHASES_MASK),
    CONSTANT(BVR_BUILD_RAILS_SHIFT),
    CONSTANT(BVR_BUILD_RAILS_MASK),
    CONSTANT(BVR_BUILD_RAIL_A_SHIFT),
    CONSTANT(BVR_BUILD_RAIL_A_MASK),
    CONSTANT(BVR_BUILD_RAIL_B_SHIFT),
    CONSTANT(BVR_BUILD_RAIL_B_MASK),
    CONSTANT(BVR_BUILD_6P),
    CONSTANT(BVR_BUILD_4P2),
    CONSTANT(BVR_CTRL_RAIL_EN_SHIFT),
    CONSTANT(BVR_CTRL_RAIL_EN_MASK),
    CONSTANT(BVR_STATUS_UPDATE_PENDING),
    CONSTANT(BVR_RAIL_OFF),
    CONSTANT(BVR_RAIL_SOFT_START),
    CONSTANT(BVR_RAIL_REGULATE),
    CONSTANT(BVR_RAIL_FAULT),
    CONSTANT(BVR_IRQ_FAULT0),
    CONSTANT(BVR_IRQ_FAULT1),
    CONSTANT(BVR_IRQ_SHOOT),
    CONSTANT(BVR_IRQ_OC_CUT),
    CONSTANT(BVR_IRQ_REJECT),
    CONSTANT(BVR_IRQ_STALLED),
    CONSTANT(BVR_IRQ_ALL),
    CONSTANT(BVR_FAULT_OC),
    CONSTANT(BVR_FAULT_OV),
    CONSTANT(BVR_FAULT_UV),
    CONSTANT(BVR_FAULT_STAGE),
    CONSTANT(BVR_FAULT_ERR_STALE),
    CONSTANT(BVR_FAULT_ERR_FROZEN),
    CONSTANT(BVR_FAULT_SHOOT),
    CONSTANT(BVR_FAULT_ALL),
    CONSTANT(BVR_CNT_CLEAR_ALL),
    CONSTANT(BVR_PWM_MIN_PULSE_SHIFT),
    CONSTANT(BVR_PWM_MIN_PULSE_MASK),
    CONSTANT(BVR_PWM_ERR_ADV_SHIFT),
    CONSTANT(BVR_PWM_ERR_ADV_MASK),
    CONSTANT(BVR_PWM_IPH_LEAD_SHIFT),
    CONSTANT(BVR_PWM_IPH_LEAD_MASK),
    CONSTANT(BVR_CLAMP_UMIN_SHIFT),
    CONSTANT(BVR_CLAMP_UMIN_MASK),
    CONSTANT(BVR_CLAMP_UMAX_SHIFT),
    CONSTANT(BVR_CLAMP_UMAX_MASK),
    CONSTANT(BVR_OC_LIMIT_SHIFT),
    CONSTANT(BVR_OC_LIMIT_MASK),
    CONSTANT(BVR_OC_PERSIST_SHIFT),
    CONSTANT(BVR_OC_PERSIST_MASK),
    CONSTANT(BVR_VOLT_OV_THR_SHIFT),
    CONSTANT(BVR_VOLT_OV_THR_MASK),
    CONSTANT(BVR_VOLT_UV_THR_SHIFT),
    CONSTANT(BVR_VOLT_UV_THR_MASK),
    CONSTANT(BVR_VOLT_UV_COUNT_SHIFT),
    CONSTANT(BVR_VOLT_UV_COUNT_MASK),
    CONSTANT(BVR_SHARE_SHIFT_SHIFT),
    CONSTANT(BVR_SHARE_SHIFT_MASK),
    CONSTANT(BVR_SHARE_PSHIFT_SHIFT),
    CONSTANT(BVR_SHARE_PSHIFT_MASK),
    CONSTANT(BVR_SHARE_TRIM_LIMIT_SHIFT),
    CONSTANT(BVR_SHARE_TRIM_LIMIT_MASK),
    CONSTANT(BVR_DT_CFG_BACKOFF_SHIFT),
    CONSTANT(BVR_DT_CFG_BACKOFF_MASK),
    CONSTANT(BVR_FE_ERR_MIN_SHIFT),
    CONSTANT(BVR_FE_ERR_MIN_MASK),
    CONSTANT(BVR_FE_ERR_MAX_SHIFT),
    CONSTANT(BVR_FE_ERR_MAX_MASK),
    CONSTANT(BVR_FE_IPH_MIN_SHIFT),
    CONSTANT(BVR_FE_IPH_MIN_MASK),
    CONSTANT(BVR_FE_IPH_MAX_SHIFT),
    CONSTANT(BVR_FE_IPH_MAX_MASK),
    CONSTANT(BVR_FE_VI_MIN_SHIFT),
    CONSTANT(BVR_FE_VI_MIN_MASK),
    CONSTANT(BVR_FE_VI_MAX_SHIFT),
    CONSTANT(BVR_FE_VI_MAX_MASK),
    CONSTANT(BVR_FE_MEDIAN),
    CONSTANT(BVR_FE_STUCK_SHIFT),
    CONSTANT(BVR_FE_STUCK_MASK),
    CONSTANT(BVR_FE_STALE_SHIFT),
    CONSTANT(BVR_FE_STALE_MASK),
    CONSTANT(BVR_FE_SOFT_SHIFT_SHIFT),
    CONSTANT(BVR_FE_SOFT_SHIFT_MASK),
    CONSTANT(BVR_FE_FROZEN_SHIFT),
    CONSTANT(BVR_FE_FROZEN_MASK),
    CONSTANT(BVR_VSET_TARGET_SHIFT),
    CONSTANT(BVR_VSET_TARGET_MASK),
    CONSTANT(BVR_VSET_SLEW_SHIFT),
    CONSTANT(BVR_VSET_SLEW_MASK),
    CONSTANT(BVR_SHED_FORCE_N_SHIFT),
    CONSTANT(BVR_SHED_FORCE_N_MASK),
    CONSTANT(BVR_SHED_AUTO),
    CONSTANT(BVR_SHED_DWELL_SHIFT),
    CONSTANT(BVR_SHED_DWELL_MASK),
    CONSTANT(BVR_SHED_ADD_THR_SHIFT),
    CONSTANT(BVR_SHED_ADD_THR_MASK),
    CONSTANT(BVR_SHED_SHED_THR_SHIFT),
    CONSTANT(BVR_SHED_SHED_THR_MASK),
    CONSTANT(BVR_ERR_BAND_SHIFT),
    CONSTANT(BVR_ERR_BAND_MASK),
    CONSTANT(BVR_COEF_LO_SHIFT),
    CONSTANT(BVR_COEF_LO_MASK),
    CONSTANT(BVR_COEF_HI_SHIFT),
    CONSTANT(BVR_COEF_HI_MASK),
    CONSTANT(BVR_COEF_SHIFT_SHIFT),
    CONSTANT(BVR_COEF_SHIFT_MASK),
    CONSTANT(BVR_BAND_THR1_SHIFT),
    CONSTANT(BVR_BAND_THR1_MASK),
    CONSTANT(BVR_BAND_THR2_SHIFT),
    CONSTANT(BVR_BAND_THR2_MASK),
    CONSTANT(BVR_BAND_THR3_SHIFT),
    CONSTANT(BVR_BAND_THR3_MASK),
    CONSTANT(BVR_BAND_HYST_SHIFT),
    CONSTANT(BVR_BAND_HYST_MASK),
    CONSTANT(BVR_DUTY_CMD_SHIFT),
    CONSTANT(BVR_DUTY_CMD_MASK),
    CONSTANT(BVR_DUTY_BAND_SHIFT),
    CONSTANT(BVR_DUTY_BAND_MASK),
    CONSTANT(BVR_IRAIL_SHIFT),
    CONSTANT(BVR_IRAIL_MASK),
    CONSTANT(BVR_DT_LH_SHIFT),
    CONSTANT(BVR_DT_LH_MASK),
    CONSTANT(BVR_DT_HL_SHIFT),
    CONSTANT(BVR_DT_HL_MASK),
    CONSTANT(BVR_DT_FLOOR_LH_SHIFT),
    CONSTANT(BVR_DT_FLOOR_LH_MASK),
    CONSTANT(BVR_DT_FLOOR_HL_SHIFT),
    CONSTANT(BVR_DT_FLOOR_HL_MASK),
    CONSTANT(BVR_DT_MAX),
    CONSTANT(BVR_COUNT_MASK),
    CONSTANT(BVR_OPT_EN),
    CONSTANT(BVR_OPT_CONV_R_SHIFT),
    CONSTANT(BVR_OPT_CONV_R_MASK),
    CONSTANT(BVR_OPT_START_STEP_SHIFT),
    CONSTANT(BVR_OPT_START_STEP_MASK),
    CONSTANT(BVR_OPT_MAX_STEP_SHIFT),
    CONSTANT(BVR_OPT_MAX_STEP_MASK),
    CONSTANT(BVR_OPT_SETTLE_SHIFT),
    CONSTANT(BVR_OPT_SETTLE_MASK),
    CONSTANT(BVR_OPT_PAIRS_SHIFT),
    CONSTANT(BVR_OPT_PAIRS_MASK),
    CONSTANT(BVR_OPT_PAIRS_MAX_SHIFT),
    CONSTANT(BVR_OPT_PAIRS_MAX_MASK),
    CONSTANT(BVR_OPT_TRIM_MAX_STEP_SHIFT),
    CONSTANT(BVR_OPT_TRIM_MAX_STEP_MASK),
    CONSTANT(BVR_OPT_RERUNS_SHIFT),
    CONSTANT(BVR_OPT_RERUNS_MASK),
    CONSTANT(BVR_PE_WIN_SHIFT),
    CONSTANT(BVR_PE_WIN_MASK),
    CONSTANT(BVR_PE_SETTLE_SHIFT),
    CONSTANT(BVR_PE_SETTLE_MASK),
    CONSTANT(BVR_PE_VAR_SHIFT_SHIFT),
    CONSTANT(BVR_PE_VAR_SHIFT_MASK),
    CONSTANT(BVR_PE_K_SHIFT),
    CONSTANT(BVR_PE_K_MASK),
    CONSTANT(BVR_PE_REJ_LIMIT_SHIFT),
    CONSTANT(BVR_PE_REJ_LIMIT_MASK),
    CONSTANT(BVR_PE_LOAD_DELTA_SHIFT),
    CONSTANT(BVR_PE_LOAD_DELTA_MASK),
    CONSTANT(BVR_PE_CONTRAST_LIMIT_SHIFT),
    CONSTANT(BVR_PE_CONTRAST_LIMIT_MASK),
    CONSTANT(BVR_PE_PAIR_LIMIT_SHIFT),
    CONSTANT(BVR_PE_PAIR_LIMIT_MASK),
    CONSTANT(BVR_PE_OFFS_SHIFT_SHIFT),
    CONSTANT(BVR_PE_OFFS_SHIFT_MASK),
    CONSTANT(BVR_PE_OFFS_LH_SHIFT),
    CONSTANT(BVR_PE_OFFS_LH_MASK),
    CONSTANT(BVR_PE_OFFS_HL_SHIFT),
    CONSTANT(BVR_PE_OFFS_HL_MASK),
    CONSTANT(BVR_LEARN_SEL_PHASE_SHIFT),
    CONSTANT(BVR_LEARN_SEL_PHASE_MASK),
    CONSTANT(BVR_LEARN_SEL_BAND_SHIFT),
    CONSTANT(BVR_LEARN_SEL_BAND_MASK),
    CONSTANT(BVR_LEARN_LH_SHIFT),
    CONSTANT(BVR_LEARN_LH_MASK),
    CONSTANT(BVR_LEARN_HL_SHIFT),
    CONSTANT(BVR_LEARN_HL_MASK),
    CONSTANT(BVR_LEARN_LH_VALID),
    CONSTANT(BVR_LEARN_HL_VALID),
    CONSTANT(BVR_OPT_GROUP_SHIFT),
    CONSTANT(BVR_OPT_GROUP_MASK),
    CONSTANT(BVR_OPT_STEP_SHIFT),
    CONSTANT(BVR_OPT_STEP_MASK),
    CONSTANT(BVR_OPT_DECISIONS_SHIFT),
    CONSTANT(BVR_OPT_DECISIONS_MASK),
    CONSTANT(BVR_OPT_DROPS_SHIFT),
    CONSTANT(BVR_OPT_DROPS_MASK),
    CONSTANT(BVR_PE_VAR_HI_SHIFT),
    CONSTANT(BVR_PE_VAR_HI_MASK),
    CONSTANT(BVR_PE_VERDICT_SHIFT),
    CONSTANT(BVR_PE_VERDICT_MASK),
    CONSTANT(BVR_PE_VERDICT_NONE),
    CONSTANT(BVR_PE_VERDICT_B),
    CONSTANT(BVR_PE_VERDICT_A),
    CONSTANT(BVR_PE_GROUP_FLAGGED),
    CONSTANT(BVR_PE_BUSY),
    CONSTANT(BVR_PE_WINDOW_FLAGGED),
    CONSTANT(BVR_PE_ORDER_BAAB),
    CONSTANT(BVR_PE_LEAD_IN),
    CONSTANT(BVR_PE_PAIR_DONE),
    CONSTANT(BVR_PE_POOL_N_SHIFT),
    CONSTANT(BVR_PE_POOL_N_MASK),
    CONSTANT(BVR_PE_GROUPS_SHIFT),
    CONSTANT(BVR_PE_GROUPS_MASK),
    CONSTANT(BVR_PE_PAIR_FLAGGED),
    CONSTANT(BVR_PH_OFF),
    CONSTANT(BVR_PH_LS_ON),
    CONSTANT(BVR_PH_DEAD_LH),
    CONSTANT(BVR_PH_HS_ON),
    CONSTANT(BVR_PH_DEAD_HL),
    CONSTANT(BVR_CTRL_RESET_6P),
    CONSTANT(BVR_CTRL_RESET_4P2),
    CONSTANT(BVR_PWM_CFG_RESET),
    CONSTANT(BVR_COMP_CLAMP_RESET),
    CONSTANT(BVR_PROT_OC_RESET),
    CONSTANT(BVR_PROT_VOLT_RESET),
    CONSTANT(BVR_SHARE_RESET),
    CONSTANT(BVR_DT_CFG_RESET),
    CONSTANT(BVR_FE_ERR_CFG_RESET),
    CONSTANT(BVR_FE_ERR_FROZEN_RESET),
    CONSTANT(BVR_FE_ERR_RANGE_RESET),
    CONSTANT(BVR_FE_IPH_RANGE_RESET),
    CONSTANT(BVR_FE_VI_RANGE_RESET),
    CONSTANT(BVR_FE_ERR_CHAN_RESET),
    CONSTANT(BVR_FE_IPH_CHAN_RESET),
    CONSTANT(BVR_FE_VIN_CHAN_RESET),
    CONSTANT(BVR_FE_IIN_CHAN_RESET),
    CONSTANT(BVR_VSET_RESET),
    CONSTANT(BVR_SHED_RESET),
    CONSTANT(BVR_SHED_THR_RESET),
    CONSTANT(BVR_ERR_BAND_RESET),
    CONSTANT(BVR_COEF01_RESET_6P),
    CONSTANT(BVR_COEF23_RESET_6P),
    CONSTANT(BVR_COEF45_RESET_6P),
    CONSTANT(BVR_COEF_SHIFT_RESET_6P),
    CONSTANT(BVR_COEF01_RESET_4P),
    CONSTANT(BVR_COEF23_RESET_4P),
    CONSTANT(BVR_COEF45_RESET_4P),
    CONSTANT(BVR_COEF_SHIFT_RESET_4P),
    CONSTANT(BVR_COEF01_RESET_2P),
    CONSTANT(BVR_COEF23_RESET_2P),
    CONSTANT(BVR_COEF45_RESET_2P),
    CONSTANT(BVR_COEF_SHIFT_RESET_2P),
    CONSTANT(BVR_BAND_THR01_RESET),
    CONSTANT(BVR_BAND_THR2H_RESET),
    CONSTANT(BVR_DT_LIVE_RESET),
    CONSTANT(BVR_DT_CMD_RESET),
    CONSTANT(BVR_FLOOR_RESET),
    CONSTANT(BVR_DT_TABLE_RESET),
    CONSTANT(BVR_OPT_CTRL_RESET),
    CONSTANT(BVR_OPT_SETTLE_RESET),
    CONSTANT(BVR_PE_CFG_RESET),
    CONSTANT(BVR_PE_VAR_INIT_RESET),
    CONSTANT(BVR_PE_LIMITS_RESET),
    CONSTANT(BVR_LEARN_SEL_RESET),
    CONSTANT(BVR_OPT_POOL_RESET),
    CONSTANT(BVR_PE_CONTRAST_RESET),
    CONSTANT(BVR_PE_PAIR_RESET),
};

#define HEADER_CONSTANTS ((int)(sizeof header_constants / sizeof header_constants[0]))

int bvr_header_count(void) { return HEADER_CONSTANTS; }

const char *bvr_header_name(int index) {
  return (index >= 0 && index < HEADER_CONSTANTS) ? header_constants[index].name : "";
}

int bvr_header_value(int index) {
  return (index >= 0 && index < HEADER_CONSTANTS) ? (int)header_constants[index].value : 0;
}

int bvr_header_find(const char *name) {
  for (int index = 0; index < HEADER_CONSTANTS; index++) {
    if (strcmp(header_constants[index].name, name) == 0) return index;
  }
  return -1;
}

/* -----------------------------------------------------------------------------
 * Access program
 * ----------------------------------------------------------------------------- */
/* The testbench cannot suspend inside a DPI call, so the driver is recorded
 * as a list of accesses that the testbench runs on the bus and hands back for
 * checking. A poll repeats its read once per period up to its limit. */
enum { OP_WRITE, OP_READ, OP_ERROR_WRITE, OP_ERROR_READ, OP_POLL, OP_PERIODS };

#define MAX_OPS 1024

struct access {
  int kind;
  uint32_t addr;
  uint32_t data;
  uint32_t mask;
  int limit;
  const char *what;
};

/* One program per build, because both harnesses run at once */
static struct access programs[2][MAX_OPS];
static struct access *program;
static int program_length;

static void add(int kind, uint32_t addr, uint32_t data, uint32_t mask, int limit,
                const char *what) {
  if (program_length < MAX_OPS) {
    struct access *step = &program[program_length];
    step->kind = kind;
    step->addr = addr;
    step->data = data;
    step->mask = mask;
    step->limit = limit;
    step->what = what;
  }
  program_length++;
}

static void reg_write(uint32_t addr, uint32_t data) { add(OP_WRITE, addr, data, 0, 0, "write"); }

static void reg_expect(uint32_t addr, uint32_t value, const char *what) {
  add(OP_READ, addr, value, 0xFFFFFFFFu, 0, what);
}

static void reg_expect_field(uint32_t addr, uint32_t value, uint32_t mask, const char *what) {
  add(OP_READ, addr, value, mask, 0, what);
}

static void reg_poll(uint32_t addr, uint32_t value, uint32_t mask, int periods,
                     const char *what) {
  add(OP_POLL, addr, value, mask, periods, what);
}

static void wait_periods(int periods) { add(OP_PERIODS, 0, 0, 0, periods, "periods"); }

/* -----------------------------------------------------------------------------
 * Rail set-up values
 * ----------------------------------------------------------------------------- */
static uint32_t vset_word(int rail) {
  return BVR_FIELD_SET(BVR_VSET_TARGET, rail == 0 ? 800u : 1000u) | BVR_FIELD_SET(BVR_VSET_SLEW, 2u);
}

static uint32_t shed_word(void) {
  return BVR_SHED_AUTO | BVR_FIELD_SET(BVR_SHED_DWELL, 48u) | BVR_FIELD_SET(BVR_SHED_FORCE_N, 0u);
}

static uint32_t shed_thr_word(void) {
  return BVR_FIELD_SET(BVR_SHED_ADD_THR, 140u) | BVR_FIELD_SET(BVR_SHED_SHED_THR, 90u);
}

static uint32_t band_thr01_word(void) {
  return BVR_FIELD_SET(BVR_BAND_THR1, 120u) | BVR_FIELD_SET(BVR_BAND_THR2, 330u);
}

static uint32_t band_thr2h_word(void) {
  return BVR_FIELD_SET(BVR_BAND_THR3, 580u) | BVR_FIELD_SET(BVR_BAND_HYST, 25u);
}

/* Reset bank with B0 to B2 at 15/16 of their value */
static uint32_t coef_word(uint32_t reset) {
  int32_t low = (int16_t)BVR_FIELD_GET(reset, BVR_COEF_LO);
  int32_t high = (int16_t)BVR_FIELD_GET(reset, BVR_COEF_HI);
  return BVR_FIELD_SET(BVR_COEF_LO, (uint16_t)(low - low / 16)) |
         BVR_FIELD_SET(BVR_COEF_HI, (uint16_t)(high - high / 16));
}

static uint32_t dt_pair(uint32_t low_high, uint32_t high_low) {
  return BVR_FIELD_SET(BVR_DT_LH, low_high) | BVR_FIELD_SET(BVR_DT_HL, high_low);
}

static uint32_t rail_mask(int rails) { return (1u << (uint32_t)rails) - 1u; }

/* -----------------------------------------------------------------------------
 * Program
 * ----------------------------------------------------------------------------- */
int bvr_sw_build(int rails) {
  uint32_t irq_enable = BVR_IRQ_FAULT0 | BVR_IRQ_SHOOT | BVR_IRQ_OC_CUT | BVR_IRQ_STALLED;

  program = programs[rails == 2 ? 1 : 0];
  program_length = 0;

  /* Identification */
  reg_expect(BVR_REG_ID, BVR_ID_VALUE, "ID");
  reg_expect(BVR_REG_BUILD, rails == 2 ? BVR_BUILD_4P2 : BVR_BUILD_6P, "BUILD");
  reg_expect_field(BVR_REG_BUILD, BVR_FIELD_SET(BVR_BUILD_RAILS, rails), BVR_BUILD_RAILS_MASK,
                   "BUILD rails field");

  /* Reset values */
  reg_expect(BVR_REG_CTRL, rails == 2 ? BVR_CTRL_RESET_4P2 : BVR_CTRL_RESET_6P, "CTRL reset");
  reg_expect(BVR_REG_PWM_CFG, BVR_PWM_CFG_RESET, "PWM_CFG reset");
  reg_expect(BVR_REG_COMP_CLAMP, BVR_COMP_CLAMP_RESET, "COMP_CLAMP reset");
  reg_expect(BVR_REG_PROT_OC, BVR_PROT_OC_RESET, "PROT_OC reset");
  reg_expect(BVR_REG_PROT_VOLT, BVR_PROT_VOLT_RESET, "PROT_VOLT reset");
  reg_expect(BVR_REG_SHARE, BVR_SHARE_RESET, "SHARE reset");
  reg_expect(BVR_REG_DT_CFG, BVR_DT_CFG_RESET, "DT_CFG reset");
  reg_expect(BVR_REG_FE_ERR_CFG, BVR_FE_ERR_CFG_RESET, "FE_ERR_CFG reset");
  reg_expect(BVR_REG_FE_ERR_FROZEN, BVR_FE_ERR_FROZEN_RESET, "FE_ERR_FROZEN reset");
  for (int rail = 0; rail < rails; rail++) {
    reg_expect(BVR_REG_FE_RANGE(BVR_REJ_CH_ERR(rail)), BVR_FE_ERR_RANGE_RESET, "error FE_RANGE reset");
    reg_expect(BVR_REG_FE_CHAN(BVR_REJ_CH_ERR(rail)), BVR_FE_ERR_CHAN_RESET, "error FE_CHAN reset");
  }
  for (uint32_t phase = 0; phase < BVR_PHASES; phase++) {
    reg_expect(BVR_REG_FE_RANGE(BVR_REJ_CH_IPH(phase)), BVR_FE_IPH_RANGE_RESET, "phase FE_RANGE reset");
    reg_expect(BVR_REG_FE_CHAN(BVR_REJ_CH_IPH(phase)), BVR_FE_IPH_CHAN_RESET, "phase FE_CHAN reset");
  }
  reg_expect(BVR_REG_FE_RANGE(BVR_REJ_CH_VIN), BVR_FE_VI_RANGE_RESET, "input V FE_RANGE reset");
  reg_expect(BVR_REG_FE_CHAN(BVR_REJ_CH_VIN), BVR_FE_VIN_CHAN_RESET, "input V FE_CHAN reset");
  reg_expect(BVR_REG_FE_RANGE(BVR_REJ_CH_IIN), BVR_FE_VI_RANGE_RESET, "input I FE_RANGE reset");
  reg_expect(BVR_REG_FE_CHAN(BVR_REJ_CH_IIN), BVR_FE_IIN_CHAN_RESET, "input I FE_CHAN reset");
  reg_expect(BVR_REG_OPT_CTRL, BVR_OPT_CTRL_RESET, "OPT_CTRL reset");
  reg_expect(BVR_REG_OPT_SETTLE, BVR_OPT_SETTLE_RESET, "OPT_SETTLE reset");
  reg_expect(BVR_REG_PE_CFG, BVR_PE_CFG_RESET, "PE_CFG reset");
  reg_expect(BVR_REG_PE_VAR_INIT, BVR_PE_VAR_INIT_RESET, "PE_VAR_INIT reset");
  reg_expect(BVR_REG_PE_LIMITS, BVR_PE_LIMITS_RESET, "PE_LIMITS reset");
  reg_expect(BVR_REG_LEARN_SEL, BVR_LEARN_SEL_RESET, "LEARN_SEL reset");
  reg_expect(BVR_REG_OPT_POOL, BVR_OPT_POOL_RESET, "OPT_POOL reset");
  reg_expect(BVR_REG_PE_CONTRAST, BVR_PE_CONTRAST_RESET, "PE_CONTRAST reset");
  reg_expect(BVR_REG_PE_PAIR, BVR_PE_PAIR_RESET, "PE_PAIR reset");
  reg_expect_field(BVR_REG_IRQ_STATUS, 0, BVR_IRQ_STALLED, "STALLED clear after reset");
  reg_expect_field(BVR_REG_OPT_STATUS, 0, BVR_OPT_STALLED(0) | BVR_OPT_STALLED(1), "no rail stalled");
  reg_expect_field(BVR_REG_OPT_DECISIONS, 0, BVR_OPT_DROPS_MASK, "no decision dropped");
  for (int rail = 0; rail < rails; rail++) {
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_VSET), BVR_VSET_RESET, "VSET reset");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_SHED), BVR_SHED_RESET, "SHED reset");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_SHED_THR), BVR_SHED_THR_RESET, "SHED_THR reset");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_ERR_BAND), BVR_ERR_BAND_RESET, "ERR_BAND reset");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_COEF01), BVR_COEF01_RESET(rails, rail), "COEF01 reset");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_COEF23), BVR_COEF23_RESET(rails, rail), "COEF23 reset");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_COEF45), BVR_COEF45_RESET(rails, rail), "COEF45 reset");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_COEF_SHIFT), BVR_COEF_SHIFT_RESET(rails, rail), "COEF_SHIFT reset");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_BAND_THR01), BVR_BAND_THR01_RESET, "BAND_THR01 reset");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_BAND_THR2H), BVR_BAND_THR2H_RESET, "BAND_THR2H reset");
    for (uint32_t band = 0; band < BVR_BANDS; band++) {
      reg_expect(BVR_REG_DT_TABLE(rail, band), BVR_DT_TABLE_RESET, "DT_TABLE reset");
    }
  }
  for (uint32_t phase = 0; phase < BVR_PHASES; phase++) {
    reg_expect(BVR_REG_DT_LIVE(phase), BVR_DT_LIVE_RESET, "DT_LIVE reset");
    reg_expect(BVR_REG_DT_CMD(phase), BVR_DT_CMD_RESET, "DT_CMD reset");
    reg_expect(BVR_REG_FLOOR(phase), BVR_FLOOR_RESET, "FLOOR reset");
  }

  /* Errors: read-only, and rail 1 in the six-phase build */
  add(OP_ERROR_WRITE, BVR_REG_ID, 0xFFFFFFFFu, 0, 0, "write to ID");
  add(OP_ERROR_WRITE, BVR_REG_DT_LIVE(2), 0, 0, 0, "write to DT_LIVE");
  add(OP_ERROR_WRITE, BVR_REG_PE_OFFS0, 0, 0, 0, "write to PE_OFFS0");
  if (rails == 1) {
    add(OP_ERROR_READ, BVR_REG_PE_OFFS(1), 0, 0, 0, "PE_OFFS1 in the six-phase build");
    add(OP_ERROR_READ, BVR_REG_FAULT(1), 0, 0, 0, "FAULT1 in the six-phase build");
    add(OP_ERROR_READ, BVR_REG_RAIL(1, BVR_RREG_VSET), 0, 0, 0, "rail-1 VSET in the six-phase build");
    add(OP_ERROR_READ, BVR_REG_FE_RANGE(BVR_REJ_CH_ERR(1)), 0, 0, 0,
        "channel-1 FE_RANGE in the six-phase build");
    add(OP_ERROR_WRITE, BVR_REG_FE_CHAN(BVR_REJ_CH_ERR(1)), 0, 0, 0,
        "channel-1 FE_CHAN in the six-phase build");
  }

  /* Protection and front end */
  reg_write(BVR_REG_PROT_OC, BVR_FIELD_SET(BVR_OC_LIMIT, 380u) | BVR_FIELD_SET(BVR_OC_PERSIST, 6u));
  reg_write(BVR_REG_PROT_VOLT, BVR_FIELD_SET(BVR_VOLT_OV_THR, 40u) |
                                   BVR_FIELD_SET(BVR_VOLT_UV_THR, (uint8_t)-40) |
                                   BVR_FIELD_SET(BVR_VOLT_UV_COUNT, 10u));
  reg_write(BVR_REG_FE_CHAN(BVR_REJ_CH_IIN), BVR_FE_MEDIAN | BVR_FIELD_SET(BVR_FE_STUCK, 80u) |
                                                BVR_FIELD_SET(BVR_FE_STALE, 64u));
  reg_write(BVR_REG_FE_RANGE(BVR_REJ_CH_IPH(3)), BVR_FIELD_SET(BVR_FE_IPH_MIN, (uint16_t)-300) |
                                                   BVR_FIELD_SET(BVR_FE_IPH_MAX, 300u));
  if (rails == 2) irq_enable |= BVR_IRQ_FAULT1;
  reg_write(BVR_REG_IRQ_ENABLE, irq_enable);

  /* Rails: set point, shedding, bands, table and a new coefficient bank */
  for (int rail = 0; rail < rails; rail++) {
    reg_write(BVR_REG_RAIL(rail, BVR_RREG_VSET), vset_word(rail));
    reg_write(BVR_REG_RAIL(rail, BVR_RREG_SHED), shed_word());
    reg_write(BVR_REG_RAIL(rail, BVR_RREG_SHED_THR), shed_thr_word());
    reg_write(BVR_REG_RAIL(rail, BVR_RREG_ERR_BAND), BVR_FIELD_SET(BVR_ERR_BAND, 8u));
    reg_write(BVR_REG_RAIL(rail, BVR_RREG_BAND_THR01), band_thr01_word());
    reg_write(BVR_REG_RAIL(rail, BVR_RREG_BAND_THR2H), band_thr2h_word());
    for (uint32_t band = 0; band < BVR_BANDS; band++) {
      reg_write(BVR_REG_DT_TABLE(rail, band), dt_pair(150u - 10u * band, 160u - 10u * band));
    }
    reg_write(BVR_REG_RAIL(rail, BVR_RREG_COEF01), coef_word(BVR_COEF01_RESET(rails, rail)));
    reg_write(BVR_REG_RAIL(rail, BVR_RREG_COEF23),
              (BVR_COEF23_RESET(rails, rail) & BVR_COEF_HI_MASK) |
                  (coef_word(BVR_COEF23_RESET(rails, rail)) & BVR_COEF_LO_MASK));
    reg_write(BVR_REG_COMMIT, BVR_COMMIT_RAIL(rail));
    reg_expect_field(BVR_REG_STATUS, BVR_STATUS_COMMIT_PENDING(rail),
                     BVR_STATUS_COMMIT_PENDING(rail), "commit pending");
    reg_poll(BVR_REG_COMMIT, 0, BVR_COMMIT_RAIL(rail), 4, "commit done");
  }

  /* Dead times and floors, the HL floor above the 205-tick limit */
  for (uint32_t phase = 0; phase < BVR_PHASES; phase++) {
    reg_write(BVR_REG_DT_CMD(phase), dt_pair(120u + phase, 130u + phase));
    reg_write(BVR_REG_FLOOR(phase), dt_pair(20u + phase, 230u));
  }

  /* Optimizer and estimator */
  reg_write(BVR_REG_OPT_CTRL, BVR_OPT_EN | BVR_FIELD_SET(BVR_OPT_CONV_R, 6u) |
                                  BVR_FIELD_SET(BVR_OPT_START_STEP, 16u) |
                                  BVR_FIELD_SET(BVR_OPT_MAX_STEP, 48u));
  reg_write(BVR_REG_OPT_SETTLE, BVR_FIELD_SET(BVR_OPT_SETTLE, 512u));
  reg_write(BVR_REG_PE_CFG, BVR_FIELD_SET(BVR_PE_WIN, 7u) | BVR_FIELD_SET(BVR_PE_SETTLE, 8u) |
                                BVR_FIELD_SET(BVR_PE_VAR_SHIFT, 4u) | BVR_FIELD_SET(BVR_PE_K, 0x30u));
  reg_write(BVR_REG_OPT_POOL,
            BVR_FIELD_SET(BVR_OPT_PAIRS, 3u) | BVR_FIELD_SET(BVR_OPT_PAIRS_MAX, 6u) |
                BVR_FIELD_SET(BVR_OPT_TRIM_MAX_STEP, 8u) | BVR_FIELD_SET(BVR_OPT_RERUNS, 5u));
  reg_write(BVR_REG_PE_CONTRAST, BVR_FIELD_SET(BVR_PE_CONTRAST_LIMIT, 750u));
  reg_write(BVR_REG_PE_PAIR,
            BVR_FIELD_SET(BVR_PE_PAIR_LIMIT, 420u) | BVR_FIELD_SET(BVR_PE_OFFS_SHIFT, 6u));

  /* Enable every rail, then wait for the boundary */
  reg_write(BVR_REG_CTRL, BVR_FIELD_SET(BVR_CTRL_RAIL_EN, rail_mask(rails)));
  reg_expect_field(BVR_REG_STATUS, BVR_STATUS_UPDATE_PENDING, BVR_STATUS_UPDATE_PENDING,
                   "update pending before the boundary");
  wait_periods(1);
  reg_expect_field(BVR_REG_STATUS, 0, BVR_STATUS_UPDATE_PENDING, "update pending after the boundary");

  /* Readback */
  reg_expect(BVR_REG_CTRL, BVR_FIELD_SET(BVR_CTRL_RAIL_EN, rail_mask(rails)), "CTRL");
  reg_expect(BVR_REG_IRQ_ENABLE, irq_enable, "IRQ_ENABLE");
  reg_expect_field(BVR_REG_PROT_OC, 380u, BVR_OC_LIMIT_MASK, "OC_LIMIT");
  reg_expect_field(BVR_REG_PROT_VOLT, BVR_FIELD_SET(BVR_VOLT_UV_THR, 0xD8u), BVR_VOLT_UV_THR_MASK,
                   "UV_THR");
  reg_expect_field(BVR_REG_FE_CHAN(BVR_REJ_CH_IIN), BVR_FIELD_SET(BVR_FE_STUCK, 80u),
                   BVR_FE_STUCK_MASK, "input I stuck threshold");
  reg_expect(BVR_REG_FE_RANGE(BVR_REJ_CH_IPH(3)), BVR_FIELD_SET(BVR_FE_IPH_MIN, 0x2D4u) |
                                                     BVR_FIELD_SET(BVR_FE_IPH_MAX, 300u),
             "phase 3 range");
  reg_expect(BVR_REG_FE_RANGE(BVR_REJ_CH_IPH(2)), BVR_FE_IPH_RANGE_RESET, "phase 2 range");
  reg_expect_field(BVR_REG_OPT_CTRL, BVR_OPT_EN, BVR_OPT_EN, "OPT_EN");
  reg_expect_field(BVR_REG_OPT_POOL, BVR_FIELD_SET(BVR_OPT_TRIM_MAX_STEP, 8u),
                   BVR_OPT_TRIM_MAX_STEP_MASK, "TRIM_MAX_STEP");
  reg_expect_field(BVR_REG_OPT_POOL, BVR_FIELD_SET(BVR_OPT_PAIRS, 3u), BVR_OPT_PAIRS_MASK, "PAIRS");
  reg_expect_field(BVR_REG_OPT_POOL, BVR_FIELD_SET(BVR_OPT_PAIRS_MAX, 6u), BVR_OPT_PAIRS_MAX_MASK,
                   "PAIRS_MAX");
  reg_expect_field(BVR_REG_OPT_POOL, BVR_FIELD_SET(BVR_OPT_RERUNS, 5u), BVR_OPT_RERUNS_MASK, "RERUNS");
  reg_expect(BVR_REG_PE_CONTRAST, 750u, "PE_CONTRAST");
  reg_expect_field(BVR_REG_PE_PAIR, 420u, BVR_PE_PAIR_LIMIT_MASK, "PAIR_LIMIT");
  reg_expect_field(BVR_REG_PE_PAIR, BVR_FIELD_SET(BVR_PE_OFFS_SHIFT, 6u), BVR_PE_OFFS_SHIFT_MASK,
                   "OFFS_SHIFT");
  reg_expect_field(BVR_REG_PE_STATUS, 0, BVR_PE_POOL_N_MASK | BVR_PE_GROUPS_MASK | BVR_PE_LEAD_IN,
                   "no pooled group");
  reg_expect(BVR_REG_PE_SUM, 0, "PE_SUM");
  for (int rail = 0; rail < rails; rail++) {
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_VSET), vset_word(rail), "VSET");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_SHED), shed_word(), "SHED");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_SHED_THR), shed_thr_word(), "SHED_THR");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_BAND_THR01), band_thr01_word(), "BAND_THR01");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_BAND_THR2H), band_thr2h_word(), "BAND_THR2H");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_COEF01), coef_word(BVR_COEF01_RESET(rails, rail)), "COEF01");
    reg_expect(BVR_REG_RAIL(rail, BVR_RREG_COEF45), BVR_COEF45_RESET(rails, rail), "COEF45");
    reg_expect(BVR_REG_DT_TABLE(rail, 3), dt_pair(120u, 130u), "DT_TABLE band 3");
  }
  for (uint32_t phase = 0; phase < BVR_PHASES; phase++) {
    reg_expect(BVR_REG_DT_CMD(phase), dt_pair(120u + phase, 130u + phase), "DT_CMD");
    reg_expect(BVR_REG_FLOOR(phase), dt_pair(20u + phase, BVR_DT_MAX), "FLOOR");
  }
  reg_expect_field(BVR_REG_STATUS, 0, BVR_STATUS_COMMIT_PENDING(0) | BVR_STATUS_COMMIT_PENDING(1),
                   "commit pending at the end");

  return program_length <= MAX_OPS ? program_length : -1;
}

void bvr_sw_op(int rails, int index, int *kind, int *addr, int *data, int *mask, int *limit) {
  const struct access *step = &programs[rails == 2 ? 1 : 0][index];
  *kind = step->kind;
  *addr = (int)step->addr;
  *data = (int)step->data;
  *mask = (int)step->mask;
  *limit = step->limit;
}

/* Returns 1 and prints the access when the result differs from the header's
 * value, 0 otherwise */
int bvr_sw_result(int rails, int index, int rdata, int slverr) {
  const struct access *step = &programs[rails == 2 ? 1 : 0][index];
  uint32_t value = (uint32_t)rdata;
  int failed = 0;

  switch (step->kind) {
    case OP_WRITE:
      failed = slverr != 0;
      break;
    case OP_READ:
    case OP_POLL:
      failed = slverr != 0 || (value & step->mask) != step->data;
      break;
    case OP_ERROR_WRITE:
    case OP_ERROR_READ:
      failed = slverr == 0;
      break;
    default:
      break;
  }
  if (failed) {
    printf("regs_sw %d-rail: %s at 0x%03X read 0x%08X err %d, expected 0x%08X under mask 0x%08X\n",
           rails, step->what, (unsigned)step->addr, (unsigned)value, slverr,
           (unsigned)step->data, (unsigned)step->mask);
  }
  return failed;
}

#ifdef __cplusplus
}
#endif
