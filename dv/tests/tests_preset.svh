// =============================================================================
// tests_preset.svh : compensator preset at code 0 and on a DT_LH load
// =============================================================================

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
localparam int     PRESET_MV            = 800;
localparam int     PRESET_CODE          = 791;
localparam int     PRESET_VIN_CODE      = 2500;
localparam int     PRESET_DT_RESET      = 205;
localparam int     PRESET_DT_OLD        = 144;
localparam int     PRESET_DT_NEW        = 48;
localparam int     PRESET_WRITE_CNT     = 152;
localparam int     PRESET_PIN_CNT       = 290;
localparam longint PRESET_DUTY_MAX      = 16383;
localparam int     PRESET_FALL_CODES    = 2;
localparam int     PRESET_START_PERIODS = 8;
localparam int     PRESET_SETTLE        = 6;
localparam real    PRESET_FULL_V        = 1.1;
localparam real    PRESET_ZERO_V        = 1.0e-3;

// Error slot whose sample is moved to the last cycle of the period
function automatic int preset_slot(int rail);
  if (RAILS == 1) return 53;
  return (rail == 1) ? 40 : 80;
endfunction

// -----------------------------------------------------------------------------
// Preset formula
// -----------------------------------------------------------------------------
// Interface Specification, section 8.3, with the reciprocal table computed here
function automatic int preset_formula(int code, int vin_code, int dead_lh, bit falling);
  int     lead;
  int     index;
  longint denominator;
  longint recip;
  longint duty;

  if (vin_code == 0) begin
    duty = (code == 0) ? 0 : PRESET_DUTY_MAX;
  end else begin
    lead = 0;
    for (int b = 0; b < 12; b++) if (vin_code >= (1 << b)) lead = b;
    index       = ((vin_code << 7) >> lead) & 'h7F;
    denominator = 64'd2048 + 64'd16 * longint'(index) + 64'd8;
    recip       = ((64'd1 << 28) + denominator) / (2 * denominator);
    duty        = (5 * longint'(code) * recip) >>> (6 + lead);
    if (duty > PRESET_DUTY_MAX) duty = PRESET_DUTY_MAX;
  end

  if (falling) return int'(duty);
  return (duty > longint'(dead_lh)) ? int'(duty) - dead_lh : 0;
endfunction

// -----------------------------------------------------------------------------
// Monitor
// -----------------------------------------------------------------------------
// The converters' answers while the rail is stopped, the preset strobe with
// the cycle before it, and the rail from the strobe on.
bit         preset_on;
int         preset_rail;
bit         preset_seen;
int         preset_duty_seen;
int         preset_cnt;
int         preset_code;
int         preset_dt_deciding;
int         preset_dt_strobe;
int         preset_dt_q;
int         preset_vin;
int         preset_err_last;
int         preset_err_before;
bit         preset_regulating;
bit         preset_fault_seen;
bit         preset_crowbar_seen;
real        preset_reg_low;
real        preset_reg_high;
real        preset_il_low;
real        preset_il_high;
logic [1:0] preset_state_q;

initial preset_on = 1'b0;

always @(posedge clk) begin
  if (preset_on) begin
    logic [1:0] state;
    int         first;
    real        volts;

    state = rail_state(preset_rail);
    first = prot_first_phase(preset_rail);
    volts = u_plant.vout[preset_rail];

    // Answers seen by the sequencer while stopped
    if (bvr_vin_vld_i === 1'b1 && !preset_seen) preset_vin = int'(bvr_vin_data_i);
    if (bvr_err_vld_i[preset_rail] === 1'b1 && !preset_seen && state == BVR_RAIL_OFF) begin
      preset_err_before = preset_err_last;
      preset_err_last   = int'($signed(bvr_err_data_i[preset_rail*8+:8]));
    end

    // Preset strobe
    if (!preset_seen && u_dut.bvr_seq_preset[preset_rail] === 1'b1) begin
      preset_seen        = 1'b1;
      preset_duty_seen   = int'(u_dut.bvr_seq_preset_duty[preset_rail*14+:14]);
      preset_cnt         = int'(u_dut.bvr_dpwm_cnt);
      preset_code        = int'(bvr_vset_code_o[preset_rail*10+:10]);
      preset_dt_deciding = preset_dt_q;
      preset_dt_strobe   = int'(u_dut.bvr_opt_dt_lh[first*8+:8]);
    end

    // Rail after the start
    if (preset_seen) begin
      if (state == BVR_RAIL_FAULT && preset_state_q != BVR_RAIL_FAULT) preset_fault_seen = 1'b1;
      if (u_dut.bvr_seq_crowbar[preset_rail]) preset_crowbar_seen = 1'b1;
      if (state == BVR_RAIL_REGULATE) preset_regulating = 1'b1;
      if (preset_regulating && volts < preset_reg_low) preset_reg_low = volts;
      if (preset_regulating && volts > preset_reg_high) preset_reg_high = volts;
      for (int p = 0; p < 6; p++) begin
        if (u_plant.rail_of[p] != preset_rail) continue;
        if (u_plant.il[p] < preset_il_low) preset_il_low = u_plant.il[p];
        if (u_plant.il[p] > preset_il_high) preset_il_high = u_plant.il[p];
      end
    end

    preset_state_q = state;
    preset_dt_q    = int'(u_dut.bvr_opt_dt_lh[first*8+:8]);
  end
end

task automatic preset_watch_begin(int rail);
  preset_rail         = rail;
  preset_seen         = 1'b0;
  preset_duty_seen    = -1;
  preset_cnt          = -1;
  preset_code         = -1;
  preset_dt_deciding  = -1;
  preset_dt_strobe    = -1;
  preset_dt_q         = -1;
  preset_vin          = -1;
  preset_err_last     = 0;
  preset_err_before   = 0;
  preset_regulating   = 1'b0;
  preset_fault_seen   = 1'b0;
  preset_crowbar_seen = 1'b0;
  preset_reg_low      = RESTART_NO_MIN;
  preset_reg_high     = -RESTART_NO_MIN;
  preset_il_low       = RESTART_NO_MIN;
  preset_il_high      = -RESTART_NO_MIN;
  preset_state_q      = rail_state(rail);
  preset_on           = 1'b1;
endtask

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
task automatic preset_set_target(int rail, int mv);
  logic [31:0] data;
  apb_read(rail_reg(rail, BVR_RREG_VSET), data);
  data[BVR_VSET_TARGET_LSB+:10] = 10'(mv);
  apb_write(rail_reg(rail, BVR_RREG_VSET), data);
endtask

task automatic preset_write_dt(int phase, int dt_lh, int period, string name);
  logic [31:0] data;
  data = {16'd0, 8'(PRESET_DT_RESET), 8'(dt_lh)};
  if (period < 0) apb_write(BVR_REG_DT_CMD + 12'(4 * phase), data);
  else edge_write_at(period, PRESET_WRITE_CNT, BVR_REG_DT_CMD + 12'(4 * phase), data, name);
endtask

// Cycles from an error request to its sample at the sequencer
task automatic preset_sample_delay(int rail, output int delay);
  longint requested;
  @(negedge clk);
  while (bvr_err_req_o[rail] !== 1'b1) @(negedge clk);
  requested = cycle_count;
  @(negedge clk);
  while (u_dut.bvr_fe_err_vld[rail] !== 1'b1) @(negedge clk);
  delay = int'(cycle_count - requested);
endtask

// The preset against the formula, then soft start, REGULATE and a hold
task automatic preset_finish(int rail, int code, int vin_code, int dead_lh, string name);
  longint limit;
  bit     falling;
  int     expected;
  real    target;

  target = 1.0e-3 * real'(PRESET_MV);
  limit  = cycle_count + longint'(PRESET_START_PERIODS) * BVR_PERIOD_CYCLES;
  while (!preset_seen) begin
    if (rail_state(rail) == BVR_RAIL_FAULT) tb_fail($sformatf("%s: rail faulted before the start", name));
    if (cycle_count > limit)
      tb_fail($sformatf("%s: no start within %0d periods of the enable", name, PRESET_START_PERIODS));
    @(posedge clk);
  end
  set_load(rail, RESTART_LOAD_A);

  falling  = preset_err_last <= -PRESET_FALL_CODES && preset_err_before > -128 &&
             preset_err_before < 127;
  expected = preset_formula(code, vin_code, dead_lh, falling);
  $display("RESULT %s: preset %0d ticks at code %0d, input code %0d, DT_LH %0d, expected %0d",
           name, preset_duty_seen, preset_code, preset_vin, dead_lh, expected);
  tb_check(preset_code == code && preset_vin == vin_code && !falling,
           $sformatf("%s: start at code %0d, input code %0d, falling %0d, not code %0d, input code %0d, holding",
                     name, preset_code, preset_vin, falling, code, vin_code));
  tb_check(preset_duty_seen == expected,
           $sformatf("%s: preset %0d ticks, expected %0d", name, preset_duty_seen, expected));

  // Soft start to REGULATE, then a hold
  limit = cycle_count + (longint'(PRESET_MV) + 64'sd400) * BVR_PERIOD_CYCLES;
  while (!preset_regulating && !preset_fault_seen && cycle_count < limit) @(posedge clk);
  if (preset_regulating) wait_periods(RESTART_HOLD);
  preset_on = 1'b0;

  $display("RESULT %s: output %.4f to %.4f V from REGULATE, phase current %.2f to %.2f A from the start",
           name, preset_reg_low, preset_reg_high, preset_il_low, preset_il_high);
  tb_check(!preset_fault_seen, $sformatf("%s: rail faulted after the start", name));
  tb_check(!preset_crowbar_seen, $sformatf("%s: crowbar fired after the start", name));
  tb_check(preset_regulating, $sformatf("%s: REGULATE never reached", name));
  tb_check(preset_reg_low >= target - RESTART_BAND_V && preset_reg_high <= target + RESTART_BAND_V,
           $sformatf("%s: output %.4f to %.4f V from REGULATE, outside %.0f mV of %.3f V", name,
                     preset_reg_low, preset_reg_high, 1.0e3 * RESTART_BAND_V, target));
  tb_check(preset_il_low >= RESTART_IL_MIN_A,
           $sformatf("%s: phase current down to %.2f A", name, preset_il_low));
  check_no_fault(rail, name);
endtask

// -----------------------------------------------------------------------------
// Start from code 0 on a zero input sample
// -----------------------------------------------------------------------------
// Every input-voltage conversion answers 0 and the output sits at 0 V, so the
// code stays at 0 until the rail is enabled.
task automatic run_preset_code_zero(int rail, string name);
  u_vi_adc.stuck_code[0] = 0;
  u_vi_adc.stuck_en[0]   = 1'b1;
  set_load(rail, 0.0);
  reset_dut(8);
  wait_cycles(8);
  preset_set_target(rail, PRESET_MV);
  wait_periods(PRESET_SETTLE);
  if (int'(bvr_vset_code_o[rail*10+:10]) != 0 || u_plant.vout[rail] > PRESET_ZERO_V)
    tb_fail($sformatf("%s: code %0d mV with the output at %.4f V before the enable", name,
                      bvr_vset_code_o[rail*10+:10], u_plant.vout[rail]));

  preset_watch_begin(rail);
  wait_periods(1);
  rail_en_pin[rail] = 1'b1;
  preset_finish(rail, 0, 0, PRESET_DT_RESET, name);
endtask

task automatic test_preset_code_zero();
  run_preset_code_zero(0, "preset_code_zero");
endtask

task automatic test_preset_code_zero_b();
  run_preset_code_zero(1, "preset_code_zero_b");
endtask

// -----------------------------------------------------------------------------
// Start decided in the boundary cycle that loads a new DT_LH
// -----------------------------------------------------------------------------
// ERR_ADV is set so that one error sample reaches the sequencer in the last
// cycle of the period. The pin is raised after the sample before it, so that
// sample is the first taken while enabled and the start is decided in the
// boundary cycle, which also loads the DT_CMD write made at count 152.
task automatic run_preset_dt_boundary(int rail, string name);
  logic [31:0] data;
  int          first;
  int          delay;
  int          period;

  first = prot_first_phase(rail);
  set_load(rail, 0.0);
  reset_dut(8);
  wait_cycles(8);
  preset_set_target(rail, PRESET_MV);
  preset_write_dt(first, PRESET_DT_OLD, -1, name);

  preset_sample_delay(rail, delay);
  apb_read(BVR_REG_PWM_CFG, data);
  data[BVR_PWM_ERR_ADV_LSB+:8] = 8'((preset_slot(rail) + 1 + delay) % BVR_PERIOD_CYCLES);
  apb_write(BVR_REG_PWM_CFG, data);

  // Codes move in 2 mV steps from 0, so an odd code is reached from the
  // DAC's full scale.
  u_plant.precharge(rail, PRESET_FULL_V);
  wait_periods(PRESET_SETTLE);
  u_plant.precharge(rail, 1.0e-3 * real'(PRESET_CODE));
  wait_periods(PRESET_SETTLE);
  if (int'(bvr_vset_code_o[rail*10+:10]) != PRESET_CODE)
    tb_fail($sformatf("%s: code %0d mV before the enable, not %0d", name,
                      bvr_vset_code_o[rail*10+:10], PRESET_CODE));

  // DT_CMD write and pin in the period that the start boundary ends
  preset_watch_begin(rail);
  period = edge_period + 2;
  preset_write_dt(first, PRESET_DT_NEW, period, name);
  edge_wait_at(period, PRESET_PIN_CNT, name);
  rail_en_pin[rail] = 1'b1;
  edge_wait_at(period + 1, 2, name);

  $display("RESULT %s: strobe at count %0d, DT_LH %0d in the cycle before and %0d in the strobe cycle",
           name, preset_cnt, preset_dt_deciding, preset_dt_strobe);
  tb_check(preset_seen && preset_cnt == 1 && preset_dt_deciding == PRESET_DT_OLD &&
           preset_dt_strobe == PRESET_DT_NEW,
           $sformatf("%s: start not decided in the boundary cycle that loads DT_LH %0d", name,
                     PRESET_DT_NEW));
  preset_finish(rail, PRESET_CODE, PRESET_VIN_CODE, PRESET_DT_OLD, name);
endtask

task automatic test_preset_dt_boundary();
  run_preset_dt_boundary(0, "preset_dt_boundary");
endtask

task automatic test_preset_dt_boundary_b();
  run_preset_dt_boundary(1, "preset_dt_boundary_b");
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
if (RAILS == 1) begin : g_preset_6p_tests
  `BVR_TEST(preset_code_zero)
  `BVR_TEST(preset_dt_boundary)
end

if (RAILS == 2) begin : g_preset_4p2_tests
  `BVR_TEST(preset_code_zero_b)
  `BVR_TEST(preset_dt_boundary_b)
end
