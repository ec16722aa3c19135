// =============================================================================
// tests_start_4p2.svh : 4+2 starts into a charged, loaded output
// =============================================================================

// -----------------------------------------------------------------------------
// Loads
// -----------------------------------------------------------------------------
// 10 A per phase on the started rail, as the six-phase start at 60 A. The
// other rail regulates at its usual load throughout.
localparam real START2_AMPS_PER_PHASE = 10.0;
localparam real START2_OTHER_AMPS[2]  = '{15.0, 8.0};
localparam int  START2_MV             = 800;

// -----------------------------------------------------------------------------
// Start of one rail into a charged output and a heavy load
// -----------------------------------------------------------------------------
task automatic run_start2_heavy_charged(int rail);
  logic [31:0] cuts_before;
  logic [31:0] cuts_after;
  logic [31:0] data;
  int          other;
  int          cuts;
  real         amps;
  real         other_volts;
  string       what;

  other = 1 - rail;
  amps  = START2_AMPS_PER_PHASE * real'(two_full_count(rail));
  what  = $sformatf("rail %0d start at %0d mV from 0.8 V into %.0f A", rail, START2_MV, amps);
  other_volts = 1.0e-3 * real'(START2_MV);

  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  u_load.collapse_v[rail] = HEAVY_COLLAPSE_V;
  set_load(rail, RESTART_LOAD_A);
  set_load(other, START2_OTHER_AMPS[other]);
  two_enable(other, START2_MV);
  two_wait_regulate(2'b01 << other, START2_MV);
  wait_periods(LOOP_SETTLE);

  // Charge the stopped rail and let its code settle on the output
  u_plant.precharge(rail, 0.8);
  wait_periods(4);
  apb_read(BVR_REG_OC_CNT, cuts_before);
  vout_window_clear();

  start_watch_begin(rail);
  set_load(rail, amps);
  two_enable(rail, START2_MV);
  two_wait_regulate(2'b01 << rail, START2_MV);
  $display("[%0d] %s: REGULATE with vout %.4f V, preset duty %0d ticks", cycle_count, what,
           u_plant.vout[rail], u_dut.bvr_seq_preset_duty[rail*14+:14]);
  wait_periods(RESTART_HOLD);
  start_watch_end(START2_MV, 1'b1, what);

  apb_read(BVR_REG_OC_CNT, cuts_after);
  cuts = int'(cuts_after[15:0]) - int'(cuts_before[15:0]);
  $display("RESULT %s: %0d overcurrent cuts, rail %0d at %.4f to %.4f V", what, cuts, other,
           vout_low[other], vout_high[other]);
  tb_check(cuts == 0, $sformatf("%s: %0d overcurrent cuts", what, cuts));
  tb_check(vout_low[other] > other_volts - LOOP_BAND_V && vout_high[other] < other_volts + LOOP_BAND_V,
           $sformatf("%s: rail %0d output %.4f to %.4f V", what, other, vout_low[other],
                     vout_high[other]));
  for (int r = 0; r < 2; r++) begin
    apb_read(two_fault_reg(r), data);
    tb_check(data == 32'd0, $sformatf("%s: FAULT%0d reads 0x%02h", what, r, data));
    tb_check(rail_state(r) == BVR_RAIL_REGULATE,
             $sformatf("%s: rail %0d state %0d", what, r, rail_state(r)));
  end
endtask

task automatic test_start_heavy_charged_a();
  run_start2_heavy_charged(0);
endtask

task automatic test_start_heavy_charged_b();
  run_start2_heavy_charged(1);
endtask

// -----------------------------------------------------------------------------
// Restart after an OV crowbar
// -----------------------------------------------------------------------------
// The output of a regulating rail is lifted 200 mV above its set point, which
// the OV check must crowbar. The discharged tests then pull the output to 0 V
// with the load before the clear, as the fault tests do. The charged ones clear
// the fault two periods after it latched, so the rail restarts into what the
// crowbar left on the output. They run the tested rail at 800 mV, so that this
// stays within the DAC's range and soft start must begin on the output.
localparam real OVR_STEP_V        = 0.2;
localparam real OVR_LOAD_A        = 0.1;
localparam int  OVR_MV[2]         = '{800, 1000};
localparam real OVR_OTHER_AMPS[2] = '{15.0, 8.0};
localparam real OVR_BAND_V        = 30.0e-3;
localparam real OVR_TRACK_V       = 6.0e-3;

// Watch of the restarted rail, from the clear on
bit  ovr_on;
int  ovr_rail;
bit  ovr_trace;
bit  ovr_started;
bit  ovr_regulating;
bit  ovr_fault_seen;
int  ovr_vset_start;
real ovr_vout_start;
real ovr_low;
real ovr_high;
real ovr_reg_low;
real ovr_reg_high;
real ovr_il_low;
real ovr_il_high;
int  ovr_err_high;
int  ovr_margin;
int  ovr_margin_vset;
real ovr_margin_vout;
int  ovr_err_high_vset;
real ovr_err_high_vout;
logic [1:0] ovr_state_q;

initial begin
  ovr_on    = 1'b0;
  ovr_trace = $test$plusargs("OVR_TRACE");
end

always @(posedge clk) begin
  if (ovr_on) begin
    logic [1:0] state;
    int         vset;
    real        volts;

    state = rail_state(ovr_rail);
    vset  = int'(bvr_vset_code_o[ovr_rail*10+:10]);
    volts = u_plant.vout[ovr_rail];
    if (state == BVR_RAIL_FAULT && ovr_state_q != BVR_RAIL_FAULT) ovr_fault_seen = 1'b1;
    if (!ovr_started && ovr_state_q == BVR_RAIL_OFF && state == BVR_RAIL_SOFT_START) begin
      ovr_started    = 1'b1;
      ovr_vset_start = vset;
      ovr_vout_start = volts;
    end
    if (state == BVR_RAIL_REGULATE) ovr_regulating = 1'b1;
    if (ovr_started) begin
      if (volts < ovr_low) ovr_low = volts;
      if (volts > ovr_high) ovr_high = volts;
      if (ovr_regulating && volts < ovr_reg_low) ovr_reg_low = volts;
      if (ovr_regulating && volts > ovr_reg_high) ovr_reg_high = volts;
      for (int p = 0; p < 6; p++) begin
        if (u_plant.rail_of[p] != ovr_rail) continue;
        if (u_plant.il[p] < ovr_il_low) ovr_il_low = u_plant.il[p];
        if (u_plant.il[p] > ovr_il_high) ovr_il_high = u_plant.il[p];
      end
    end
    if (u_dut.bvr_fe_err_vld[ovr_rail] === 1'b1) begin
      int code;
      code = int'($signed(u_dut.bvr_fe_verr[ovr_rail*8+:8]));
      if (ovr_started && state != BVR_RAIL_FAULT && code > ovr_err_high) begin
        ovr_err_high      = code;
        ovr_err_high_vset = vset;
        ovr_err_high_vout = volts;
      end

      // OV level in mV above the code: OV_THR, or on a rising soft-start ramp
      // the target, within the 254 mV of the error window
      if (ovr_started && state != BVR_RAIL_FAULT) begin
        int target_mv;
        int level;
        target_mv = int'(u_dut.bvr_regs_vset[ovr_rail*10+:10]);
        level     = 2 * int'(BVR_RST_OV_THR);
        if (state == BVR_RAIL_SOFT_START && vset < target_mv) begin
          if (target_mv - vset > level) level = target_mv - vset;
          if (level > 254) level = 254;
        end
        if (level - 2 * code < ovr_margin) begin
          ovr_margin      = level - 2 * code;
          ovr_margin_vset = vset;
          ovr_margin_vout = volts;
        end
      end
      if (ovr_trace)
        $display("[%0d] ovr rail %0d state %0d vset %0d err %0d duty %0d vout %.4f il %.2f %.2f",
                 cycle_count, ovr_rail, state, vset, code,
                 u_dut.bvr_comp_duty[ovr_rail*14+:14], volts,
                 u_plant.il[(ovr_rail == 0) ? 0 : 4], u_plant.il[(ovr_rail == 0) ? 1 : 5]);
    end
  end
  ovr_state_q <= rail_state(ovr_on ? ovr_rail : 0);
end

task automatic ovr_watch_begin(int rail);
  ovr_rail          = rail;
  ovr_started       = 1'b0;
  ovr_regulating    = 1'b0;
  ovr_fault_seen    = 1'b0;
  ovr_vset_start    = 0;
  ovr_vout_start    = 0.0;
  ovr_low           = RESTART_NO_MIN;
  ovr_high          = -RESTART_NO_MIN;
  ovr_reg_low       = RESTART_NO_MIN;
  ovr_reg_high      = -RESTART_NO_MIN;
  ovr_il_low        = RESTART_NO_MIN;
  ovr_il_high       = -RESTART_NO_MIN;
  ovr_err_high      = -128;
  ovr_margin        = 1000;
  ovr_margin_vset   = 0;
  ovr_margin_vout   = 0.0;
  ovr_err_high_vset = 0;
  ovr_err_high_vout = 0.0;
  ovr_state_q       = rail_state(rail);
  ovr_on            = 1'b1;
endtask

task automatic run_ov_restart(int rail, bit charged);
  logic [31:0] data;
  int          other;
  int          mv;
  real         target;
  real         v_clear;
  real         other_volts;
  longint      limit;
  string       what;

  other       = 1 - rail;
  mv          = charged ? OVR_MV[0] : OVR_MV[rail];
  target      = 1.0e-3 * real'(mv);
  other_volts = 1.0e-3 * real'(OVR_MV[other]);
  what        = $sformatf("rail %0d restart after OV, output %s", rail,
                          charged ? "charged" : "discharged");

  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  set_load(rail, OVR_LOAD_A);
  set_load(other, OVR_OTHER_AMPS[other]);
  two_enable(rail, mv);
  two_enable(other, OVR_MV[other]);
  two_wait_regulate(2'b11, OVR_MV[1]);
  wait_periods(LOOP_SETTLE);

  // Overvoltage on the output, crowbar
  wait_cycles($urandom_range(0, BVR_PERIOD_CYCLES - 1));
  u_plant.precharge(rail, u_plant.vout[rail] + OVR_STEP_V);
  prot_expect_fault(rail, BVR_FLT_OV, 1'b1, 4, what);
  vout_window_clear();

  // Discharge or not, then clear
  if (!charged) discharge_output(rail);
  v_clear = u_plant.vout[rail];
  $display("[%0d] %s: output %.4f V at the clear, phase currents %.2f and %.2f A", cycle_count,
           what, v_clear, u_plant.il[(rail == 0) ? 0 : 4], u_plant.il[(rail == 0) ? 1 : 5]);
  ovr_watch_begin(rail);
  apb_write(two_fault_reg(rail), 32'd1 << BVR_FLT_OV);
  apb_write(BVR_REG_IRQ_STATUS, 32'd1 << rail);
  apb_read(two_fault_reg(rail), data);
  tb_check(data == 32'd0, $sformatf("%s: FAULT%0d reads 0x%02h after the clear", what, rail, data));

  // Soft start to REGULATE, then a hold
  limit = cycle_count + (longint'(mv) + 64'sd600) * BVR_PERIOD_CYCLES;
  while (rail_state(rail) != BVR_RAIL_REGULATE && !ovr_fault_seen && cycle_count < limit)
    @(posedge clk);
  if (!ovr_fault_seen) wait_periods(RESTART_HOLD);
  ovr_on = 1'b0;

  $display("RESULT %s: output %.4f V at the clear, soft start from %0d mV at %.4f V", what, v_clear,
           ovr_vset_start, ovr_vout_start);
  $display("RESULT %s: output %.4f to %.4f V from the start, %.4f to %.4f V from REGULATE", what,
           ovr_low, ovr_high, ovr_reg_low, ovr_reg_high);
  $display("RESULT %s: highest error %0d codes (set point %0d mV, output %.4f V)", what,
           ovr_err_high, ovr_err_high_vset, ovr_err_high_vout);
  $display("RESULT %s: OV margin %0d mV (set point %0d mV, output %.4f V)", what, ovr_margin,
           ovr_margin_vset, ovr_margin_vout);
  $display("RESULT %s: phase current %.2f to %.2f A from the start, rail %0d at %.4f to %.4f V",
           what, ovr_il_low, ovr_il_high, other, vout_low[other], vout_high[other]);

  tb_check(ovr_started, $sformatf("%s: soft start never began", what));
  tb_check(!ovr_fault_seen, $sformatf("%s: rail faulted again in the restart", what));
  tb_check(ovr_regulating, $sformatf("%s: REGULATE never reached", what));
  tb_check(ovr_reg_low >= target - OVR_BAND_V && ovr_reg_high <= target + OVR_BAND_V,
           $sformatf("%s: output %.4f to %.4f V from REGULATE, outside %.0f mV of %.3f V", what,
                     ovr_reg_low, ovr_reg_high, 1.0e3 * OVR_BAND_V, target));
  if (charged)
    tb_check((ovr_vout_start - 1.0e-3 * real'(ovr_vset_start) <= OVR_TRACK_V) &&
             (1.0e-3 * real'(ovr_vset_start) - ovr_vout_start <= OVR_TRACK_V),
             $sformatf("%s: soft start from %0d mV with the output at %.4f V", what, ovr_vset_start,
                       ovr_vout_start));
  tb_check(ovr_il_low >= RESTART_IL_MIN_A, $sformatf("%s: phase current down to %.2f A", what,
                                                     ovr_il_low));
  tb_check(vout_low[other] > other_volts - LOOP_BAND_V && vout_high[other] < other_volts + LOOP_BAND_V,
           $sformatf("%s: rail %0d output %.4f to %.4f V", what, other, vout_low[other],
                     vout_high[other]));
  check_no_fault(rail, what);
  check_no_fault(other, what);
endtask

task automatic test_ov_restart_a_discharged();
  run_ov_restart(0, 1'b0);
endtask

task automatic test_ov_restart_a_charged();
  run_ov_restart(0, 1'b1);
endtask

task automatic test_ov_restart_b_discharged();
  run_ov_restart(1, 1'b0);
endtask

task automatic test_ov_restart_b_charged();
  run_ov_restart(1, 1'b1);
endtask

// -----------------------------------------------------------------------------
// Overvoltage on a rising soft-start ramp
// -----------------------------------------------------------------------------
// Rail B ramps from 0 V towards 1.0 V. At a code of 600 mV its output is lifted
// 150 mV above the target, which must crowbar although the code is far below.
localparam int  OVSS_MV     = 1000;
localparam int  OVSS_AT_MV  = 600;
localparam real OVSS_STEP_V = 0.15;

task automatic test_ov_soft_start_b();
  longint limit;
  int     rail;
  string  what;

  what = "rail B OV in soft start";
  rail = 1;
  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  set_load(0, OVR_OTHER_AMPS[0]);
  set_load(1, OVR_LOAD_A);
  two_enable(0, OVR_MV[0]);
  two_wait_regulate(2'b01, OVR_MV[0]);
  two_enable(1, OVSS_MV);
  prot_wait_state(1, BVR_RAIL_SOFT_START, 40, what);

  limit = cycle_count + 64'(OVSS_AT_MV + 100) * BVR_PERIOD_CYCLES;
  while (int'(bvr_vset_code_o[rail*10+:10]) < OVSS_AT_MV) begin
    if (rail_state(1) != BVR_RAIL_SOFT_START || cycle_count > limit)
      tb_fail($sformatf("%s: rail B in state %0d at a code of %0d mV", what, rail_state(1),
                        bvr_vset_code_o[rail*10+:10]));
    @(posedge clk);
  end

  u_plant.precharge(1, 1.0e-3 * real'(OVSS_MV) + OVSS_STEP_V);
  prot_expect_fault(1, BVR_FLT_OV, 1'b1, 4, what);
  $display("RESULT %s: output lifted to %.3f V at a code of %0d mV, crowbarred", what,
           1.0e-3 * real'(OVSS_MV) + OVSS_STEP_V, int'(bvr_vset_code_o[rail*10+:10]));
  check_no_fault(0, what);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
`define BVR_START_4P2_TESTS \
  `BVR_TEST(start_heavy_charged_a) \
  `BVR_TEST(start_heavy_charged_b) \
  `BVR_TEST(ov_restart_a_discharged) \
  `BVR_TEST(ov_restart_a_charged) \
  `BVR_TEST(ov_restart_b_discharged) \
  `BVR_TEST(ov_restart_b_charged) \
  `BVR_TEST(ov_soft_start_b)
