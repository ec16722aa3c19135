// =============================================================================
// tests_opt.svh : optimizer convergence and load step with perturbation
// =============================================================================

// -----------------------------------------------------------------------------
// Targets and settings
// -----------------------------------------------------------------------------
localparam real    OPT_TARGET_PCT    = 0.2;
localparam real    OPT_HOLD_S        = 20.0e-3;
localparam real    OPT_FULL_S        = 1.5;
localparam real    OPT_CONV_LIMIT_S  = 0.12;
localparam real    OPT_IIN_NOISE     = 3.0;
localparam int     OPT_WIN           = 7;
localparam int     OPT_SETTLE        = 8;
localparam int     OPT_POLL_PERIODS  = 16;
localparam int     OPT_START_SETTLE  = 400;
localparam real    CYCLES_PER_S      = 320.0e6;

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
// Production window (W = 32 (WIN + 1) = 256 periods, G = 8) and OPT_EN
task automatic opt_enable();
  logic [31:0] data;
  apb_read(BVR_REG_PE_CFG, data);
  data[BVR_PE_WIN_LSB+:5]    = 5'(OPT_WIN);
  data[BVR_PE_SETTLE_LSB+:8] = 8'(OPT_SETTLE);
  apb_write(BVR_REG_PE_CFG, data);
  apb_read(BVR_REG_OPT_CTRL, data);
  data[BVR_OPT_EN_LSB] = 1'b1;
  apb_write(BVR_REG_OPT_CTRL, data);
endtask

// PE_STATUS is read after every verdict, which hands the group flag to the
// reference model.
bit opt_readback_on;

task automatic opt_readback();
  logic [31:0] data;
  opt_readback_on = 1'b1;
  fork
    while (opt_readback_on) begin
      @(posedge u_dut.bvr_pe_verdict_vld);
      wait_cycles(2);
      apb_read(BVR_REG_PE_STATUS, data);
    end
  join_none
endtask

function automatic bit opt_ref_on();
`ifndef BVR_NO_CHECKERS
  return u_dut.u_opt_ref.enabled;
`else
  return 1'b0;
`endif
endfunction

// Waits for the rail's converged bit or the time limit. Returns the cycles
// from OPT_EN to the first converged reading, or -1.
task automatic opt_wait_converged(longint enabled_at, real limit_s, output longint conv_cycles);
  logic [31:0] data;
  longint      limit;
  limit       = enabled_at + longint'(limit_s * CYCLES_PER_S);
  conv_cycles = -1;
  while (cycle_count < limit) begin
    wait_periods(OPT_POLL_PERIODS);
    apb_read(BVR_REG_OPT_STATUS, data);
    if (data[BVR_OPT_CONVERGED_LSB]) begin
      conv_cycles = cycle_count - enabled_at;
      return;
    end
  end
endtask

// Average input power and dead-time loss over a hold, one plant block at a time
task automatic opt_measure(real amps, real hold_s, output real pin_avg, output real pin_min,
                           output real excess_pct);
  longint blocks;
  real    pin_sum;
  real    loss_sum;
  real    loss_min;

  blocks   = longint'(hold_s * CYCLES_PER_S) / longint'(BVR_PERIOD_CYCLES);
  pin_sum  = 0.0;
  loss_sum = 0.0;
  for (longint b = 0; b < blocks; b++) begin
    wait_cycles(BVR_PERIOD_CYCLES);
    pin_sum  += u_plant.pin;
    loss_sum += u_plant.dt_loss_seen(0, amps, 6);
  end
  loss_min   = u_plant.dt_loss_min(0, amps, 6);
  pin_avg    = pin_sum / real'(blocks);
  pin_min    = pin_avg - loss_sum / real'(blocks) + loss_min;
  excess_pct = 100.0 * (pin_avg - pin_min) / pin_min;
endtask

task automatic opt_show_dead_times(string name, real amps);
  for (int p = 0; p < 6; p++)
    $display("%s: phase %0d DT_LH %0d (best %0d), DT_HL %0d (best %0d), floors %0d/%0d, shoot-through %0d",
             name, p, u_plant.dt_lh_seen[p], u_plant.dt_best(p, 1'b0, amps, 6),
             u_plant.dt_hl_seen[p], u_plant.dt_best(p, 1'b1, amps, 6),
             u_dut.bvr_opt_floor_lh[p*8+:8], u_dut.bvr_opt_floor_hl[p*8+:8],
             u_plant.shoot_events[p]);
endtask

// Reference model against the registers
task automatic opt_check_model(string name);
  logic [31:0] status;
  logic [31:0] decisions;
`ifndef BVR_NO_CHECKERS
  if (!opt_ref_on()) return;
  wait (!u_dut.u_opt_ref.busy);
  apb_read(BVR_REG_OPT_STATUS, status);
  apb_read(BVR_REG_OPT_DECISIONS, decisions);
  $display("%s: model %0d verdicts, %0d decisions, %0d flagged (%0d by a source it does not derive), %0d skipped, %0d back-offs, %0d trim groups taken from the gates, %0d edge periods compared, %0d mismatches (%0d of them verdicts)",
           name, u_dut.u_opt_ref.verdict_cnt, u_dut.u_opt_ref.decision_cnt,
           u_dut.u_opt_ref.flagged_cnt, u_dut.u_opt_ref.undetected_flag_cnt,
           u_dut.u_opt_ref.skip_cnt, u_dut.u_opt_ref.backoff_cnt,
           u_dut.u_opt_ref.trim_adopt_cnt, u_dut.u_opt_ref.edges_checked,
           u_dut.u_opt_ref.mismatch_cnt, u_dut.u_opt_ref.verdict_mismatch_cnt);
  tb_check(u_dut.u_opt_ref.mismatch_cnt == 0,
           $sformatf("%0d optimizer model mismatches", u_dut.u_opt_ref.mismatch_cnt));
  tb_check(u_dut.u_opt_ref.no_readback_cnt == 0,
           $sformatf("%0d verdicts without a PE_STATUS readback", u_dut.u_opt_ref.no_readback_cnt));
  tb_check(int'(decisions[15:0]) == u_dut.u_opt_ref.decision_cnt,
           $sformatf("OPT_DECISIONS %0d, model %0d", decisions[15:0], u_dut.u_opt_ref.decision_cnt));
  tb_check(status[BVR_OPT_CONVERGED_LSB] == u_dut.u_opt_ref.converged,
           $sformatf("OPT_STATUS converged %0d, model %0d", status[BVR_OPT_CONVERGED_LSB],
                     u_dut.u_opt_ref.converged));
`endif
endtask

// -----------------------------------------------------------------------------
// Convergence from the power-on dead times
// -----------------------------------------------------------------------------
// The short form stops at convergence plus the hold. The full form measures
// the hold that ends 1.5 s after OPT_EN.
task automatic run_opt_conv(string name, real amps, bit full);
  longint      enabled_at;
  longint      conv_cycles;
  longint      hold_from;
  logic [31:0] data;
  real         pin_avg;
  real         pin_min;
  real         excess_pct;
  real         conv_ms;
  real         limit_s;
  int          limit_ms;

  reset_dut(8);
  u_vi_adc.noise_lsb[1] = OPT_IIN_NOISE;
  set_load(0, 20.0);
  start_rail(0, 800);
  load_ramp(0, amps, 20.0);
  wait_periods(OPT_START_SETTLE);
  check_no_fault(0, $sformatf("%s before OPT_EN", name));

  opt_readback();
  opt_enable();
  enabled_at = cycle_count;

  if ($value$plusargs("CONV_LIMIT_MS=%d", limit_ms)) limit_s = 1.0e-3 * real'(limit_ms);
  else limit_s = full ? OPT_FULL_S - OPT_HOLD_S : OPT_CONV_LIMIT_S;
  opt_wait_converged(enabled_at, limit_s, conv_cycles);
  conv_ms = (conv_cycles < 0) ? -1.0 : 1.0e3 * real'(conv_cycles) / CYCLES_PER_S;
  if (full) begin
    hold_from = enabled_at + longint'((OPT_FULL_S - OPT_HOLD_S) * CYCLES_PER_S);
    if (cycle_count < hold_from) wait_cycles(int'(hold_from - cycle_count));
  end

  opt_measure(amps, OPT_HOLD_S, pin_avg, pin_min, excess_pct);
  apb_read(BVR_REG_OPT_DECISIONS, data);
  opt_show_dead_times(name, amps);
  $display("RESULT %s: load %.0f A, input power %.4f W, grid minimum %.4f W, excess %.3f %%, converged after %.1f ms, %0d decisions, hold %.0f ms ending %.1f ms after OPT_EN",
           name, amps, pin_avg, pin_min, excess_pct, conv_ms, data[15:0], OPT_HOLD_S * 1.0e3,
           1.0e3 * real'(cycle_count - enabled_at) / CYCLES_PER_S);

  tb_check(conv_cycles >= 0, $sformatf("%s: no convergence within %.0f ms", name, limit_s * 1.0e3));
  tb_check(excess_pct < OPT_TARGET_PCT,
           $sformatf("%s: input power %.3f %% above the grid minimum", name, excess_pct));
  check_no_fault(0, name);
  opt_readback_on = 1'b0;
  opt_check_model(name);
endtask

task automatic test_opt_conv_20a();
  run_opt_conv("opt_conv_20a", 20.0, 1'b0);
endtask

task automatic test_opt_conv_60a();
  run_opt_conv("opt_conv_60a", 60.0, 1'b0);
endtask

task automatic test_opt_conv_20a_full();
  run_opt_conv("opt_conv_20a_full", 20.0, 1'b1);
endtask

task automatic test_opt_conv_60a_full();
  run_opt_conv("opt_conv_60a_full", 60.0, 1'b1);
endtask

// -----------------------------------------------------------------------------
// Load step with perturbation running
// -----------------------------------------------------------------------------
function automatic logic [95:0] opt_live();
  return {u_dut.bvr_opt_dt_hl, u_dut.bvr_opt_dt_lh};
endfunction

// Waits past the next verdict and its accept, then for the next change of the
// live dead times, which is a B setting being applied.
task automatic opt_wait_b(string name, int max_periods, output bit found);
  logic [95:0] held;
  longint      limit;
  found = 1'b0;
  limit = cycle_count + longint'(max_periods) * BVR_PERIOD_CYCLES;
  while (u_dut.bvr_pe_verdict_vld !== 1'b1) begin
    if (cycle_count > limit) return;
    @(posedge clk);
  end
  wait_periods(2);
  held = opt_live();
  while (opt_live() == held) begin
    if (cycle_count > limit) return;
    wait_cycles(8);
  end
  found = 1'b1;
  $display("[%0d] %s: B applied, DT_LH %012h, DT_HL %012h", cycle_count, name,
           u_dut.bvr_opt_dt_lh, u_dut.bvr_opt_dt_hl);
endtask

task automatic test_load_step_opt();
  localparam int GROUPS_BEFORE = 3;
  logic [31:0] data;
  bit          found;
  real         droop;
  real         overshoot;
  string       back_state;

  reset_dut(8);
  u_vi_adc.noise_lsb[1] = OPT_IIN_NOISE;
  set_load(0, 20.0);
  start_rail(0, 800);
  wait_periods(OPT_START_SETTLE);
  check_no_fault(0, "load_step_opt before OPT_EN");
  opt_readback();
  opt_enable();

  // Let a few decisions pass, then step in the middle of B1
  for (int g = 0; g < GROUPS_BEFORE; g++) begin
    opt_wait_b("load_step_opt", 4000, found);
    if (!found) tb_fail("load_step_opt: no B setting applied");
  end
  wait_periods(OPT_SETTLE + 32 * (OPT_WIN + 1) / 2);
  apb_read(BVR_REG_PE_STATUS, data);
  tb_check(data[BVR_PE_BUSY], "load_step_opt: no estimator group running at the step");
  tb_check(int'(u_dut.bvr_seq_nactive[2:0]) == 6,
           $sformatf("load_step_opt: %0d phases active", u_dut.bvr_seq_nactive[2:0]));

  vout_window_clear();
  set_load(0, 50.0);
  wait_periods(200);
  droop = 0.8 - vout_low[0];

  // Step back during the next B setting
  opt_wait_b("load_step_opt", 8000, found);
  if (found) wait_periods(OPT_SETTLE + 32 * (OPT_WIN + 1) / 2);
  else $display("load_step_opt: no B setting at 50 A, stepping back without one");
  vout_window_clear();
  set_load(0, 20.0);
  wait_periods(200);
  overshoot = vout_high[0] - 0.8;

  back_state = found ? "B applied" : "no B setting";
  $display("RESULT load_step_opt: N = 6, 20 to 50 A droop %.1f mV (B applied), 50 to 20 A overshoot %.1f mV (%s)",
           droop * 1.0e3, overshoot * 1.0e3, back_state);
  tb_check(droop < LOOP_STEP_BAND_V, $sformatf("droop %.1f mV", droop * 1.0e3));
  tb_check(overshoot < LOOP_STEP_BAND_V, $sformatf("overshoot %.1f mV", overshoot * 1.0e3));
  check_no_fault(0, "load_step_opt");
  opt_readback_on = 1'b0;
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
`define BVR_OPT_TESTS \
  `BVR_TEST(opt_conv_20a) \
  `BVR_TEST(opt_conv_60a) \
  `BVR_TEST(opt_conv_20a_full) \
  `BVR_TEST(opt_conv_60a_full) \
  `BVR_TEST(load_step_opt)
