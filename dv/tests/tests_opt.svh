// =============================================================================
// tests_opt.svh : optimizer convergence and load step with perturbation
// =============================================================================

// -----------------------------------------------------------------------------
// Targets and settings
// -----------------------------------------------------------------------------
localparam real    OPT_TARGET_PCT    = 0.2;
localparam real    OPT_HOLD_S        = 20.0e-3;
localparam real    OPT_FULL_S        = 1.5;
localparam real    OPT_CONV_LIMIT_S  = 0.4;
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

// PE_STATUS, PE_SUM and PE_LOADC are read after every group result, which
// hands the group flag to the reference model and lets it check the rest.
bit opt_readback_on;

task automatic opt_readback();
  logic [31:0] data;
  if (opt_readback_on) return;
  opt_readback_on = 1'b1;
  fork
    while (opt_readback_on) begin
      @(posedge u_dut.bvr_pe_verdict_vld);
      wait_cycles(2);
      apb_read(BVR_REG_PE_STATUS, data);
      apb_read(BVR_REG_PE_SUM, data);
      apb_read(BVR_REG_PE_LOADC, data);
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

// -----------------------------------------------------------------------------
// Status polling
// -----------------------------------------------------------------------------
longint opt_enabled_at;
longint opt_converged_at        = -1;
longint opt_settled_at          = -1;
int     opt_settled_polls;
int     opt_hold_polls;
int     opt_converged_decisions = -1;
bit     opt_poll_on;

task automatic opt_status_clear(longint enabled_at);
  opt_enabled_at          = enabled_at;
  opt_converged_at        = -1;
  opt_settled_at          = -1;
  opt_settled_polls       = 0;
  opt_hold_polls          = 0;
  opt_converged_decisions = -1;
endtask

// The load, the rail state and OPT_EN stay fixed in these tests, so nothing
// resets the group state and CONVERGED must hold once it has been read set.
task automatic opt_poll_status(string name, bit in_hold);
  logic [31:0] status;
  logic [31:0] decisions;
  bit          converged;
  bit          settled;

  apb_read(BVR_REG_OPT_STATUS, status);
  converged = status[BVR_OPT_CONVERGED_LSB];
  settled   = status[BVR_OPT_TRIM_SETTLED_LSB];
  tb_check(converged || !settled, $sformatf("%s: OPT_STATUS 0x%08h, TRIM_SETTLED without CONVERGED",
                                            name, status));
  if (opt_converged_at >= 0)
    tb_check(converged, $sformatf("%s: CONVERGED dropped %.1f ms after OPT_EN", name,
                                  1.0e3 * real'(cycle_count - opt_enabled_at) / CYCLES_PER_S));
  if (converged && opt_converged_at < 0) begin
    opt_converged_at = cycle_count;
    apb_read(BVR_REG_OPT_DECISIONS, decisions);
    opt_converged_decisions = int'(decisions[15:0]);
  end
  if (settled && opt_settled_at < 0) opt_settled_at = cycle_count;
  if (in_hold) begin
    opt_hold_polls++;
    if (settled) opt_settled_polls++;
  end
endtask

// Waits for the rail's converged bit or the time limit. Returns the cycles
// from OPT_EN to the first converged reading, or -1.
task automatic opt_wait_converged(string name, longint enabled_at, real limit_s,
                                  output longint conv_cycles);
  longint limit;
  limit       = enabled_at + longint'(limit_s * CYCLES_PER_S);
  conv_cycles = -1;
  opt_status_clear(enabled_at);
  while (cycle_count < limit) begin
    wait_periods(OPT_POLL_PERIODS);
    opt_poll_status(name, 1'b0);
    if (opt_converged_at >= 0) begin
      conv_cycles = opt_converged_at - enabled_at;
      return;
    end
  end
endtask

// Runs on until every trim group has converged at once, so that the model
// compares TRIM_SETTLED while set
task automatic opt_wait_settled(string name, longint enabled_at, int limit_ms);
  longint limit;
  limit = enabled_at + longint'(1.0e-3 * real'(limit_ms) * CYCLES_PER_S);
  while (opt_settled_at < 0 && cycle_count < limit) begin
    wait_periods(OPT_POLL_PERIODS);
    opt_poll_status(name, 1'b0);
  end
  tb_check(opt_settled_at >= 0, $sformatf("%s: TRIM_SETTLED not set within %0d ms", name, limit_ms));
`ifndef BVR_NO_CHECKERS
  if (opt_ref_on())
    tb_check(u_dut.u_opt_ref.settled_checked > 0,
             $sformatf("%s: no status read compared with TRIM_SETTLED set", name));
`endif
endtask

task automatic opt_poll_start(string name);
  opt_poll_on = 1'b1;
  fork
    while (opt_poll_on) begin
      wait_periods(OPT_POLL_PERIODS);
      if (opt_poll_on) opt_poll_status(name, 1'b1);
    end
  join_none
endtask

// -----------------------------------------------------------------------------
// Hold measurement
// -----------------------------------------------------------------------------
int  opt_best_dt   [12];
int  opt_hold_dt   [12];
real opt_edge_cost [12];

function automatic int opt_seen_dt(int edge_index);
  int phase;
  phase = edge_index / 2;
  return (edge_index % 2 != 0) ? u_plant.dt_hl_seen[phase] : u_plant.dt_lh_seen[phase];
endfunction

// Loss of one edge at its seen value over the same edge at its grid best (W).
// The loss model is separable per edge, so the other edge cancels.
function automatic real opt_edge_excess(int edge_index, real amps);
  int  phase;
  int  lh;
  int  hl;
  real seen;
  real best;
  phase = edge_index / 2;
  lh    = u_plant.dt_lh_seen[phase];
  hl    = u_plant.dt_hl_seen[phase];
  if (lh < 0 || hl < 0) return 0.0;
  seen = u_plant.phase_dt_power(phase, lh, hl, amps / 6.0, u_plant.vin, u_plant.vout[0]);
  if (edge_index % 2 != 0)
    best = u_plant.phase_dt_power(phase, lh, opt_best_dt[edge_index], amps / 6.0, u_plant.vin,
                                  u_plant.vout[0]);
  else
    best = u_plant.phase_dt_power(phase, opt_best_dt[edge_index], hl, amps / 6.0, u_plant.vin,
                                  u_plant.vout[0]);
  return seen - best;
endfunction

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
  for (int e = 0; e < 12; e++) begin
    opt_best_dt[e]   = u_plant.dt_best(e / 2, e % 2 != 0, amps, 6);
    opt_hold_dt[e]   = opt_seen_dt(e);
    opt_edge_cost[e] = 0.0;
  end

  for (longint b = 0; b < blocks; b++) begin
    wait_cycles(BVR_PERIOD_CYCLES);
    pin_sum  += u_plant.pin;
    loss_sum += u_plant.dt_loss_seen(0, amps, 6);
    for (int e = 0; e < 12; e++) opt_edge_cost[e] += opt_edge_excess(e, amps);
  end

  loss_min   = u_plant.dt_loss_min(0, amps, 6);
  pin_avg    = pin_sum / real'(blocks);
  pin_min    = pin_avg - loss_sum / real'(blocks) + loss_min;
  excess_pct = 100.0 * (pin_avg - pin_min) / pin_min;
  for (int e = 0; e < 12; e++) opt_edge_cost[e] = 100.0 * opt_edge_cost[e] / real'(blocks) / pin_min;
endtask

// Costs are averaged over the hold, in percent of the grid minimum
task automatic opt_show_dead_times(string name, real amps);
  for (int p = 0; p < 6; p++)
    $display("%s: phase %0d DT_LH %0d (best %0d, hold start %0d, cost %.4f %%), DT_HL %0d (best %0d, hold start %0d, cost %.4f %%), floors %0d/%0d, shoot-through %0d",
             name, p, u_plant.dt_lh_seen[p], u_plant.dt_best(p, 1'b0, amps, 6), opt_hold_dt[2*p],
             opt_edge_cost[2*p], u_plant.dt_hl_seen[p], u_plant.dt_best(p, 1'b1, amps, 6),
             opt_hold_dt[2*p+1], opt_edge_cost[2*p+1], u_dut.bvr_opt_floor_lh[p*8+:8],
             u_dut.bvr_opt_floor_hl[p*8+:8], u_plant.shoot_events[p]);
endtask

// Reference model against the registers
task automatic opt_check_model(string name);
  logic [31:0] status;
  logic [31:0] decisions;
`ifndef BVR_NO_CHECKERS
  if (!opt_ref_on()) return;
  while (!u_dut.u_opt_ref.status_steady()) @(posedge clk);
  apb_read(BVR_REG_OPT_STATUS, status);
  apb_read(BVR_REG_OPT_DECISIONS, decisions);
  $display("%s: model %0d groups (%0d starts, %0d lead-ins), %0d pairs, %0d decisions (%0d inconclusive), %0d flagged (%0d certain, %0d by load, %0d only by the read-back flag), %0d dropped, %0d skipped, %0d clamped both ways, %0d back-offs, %0d edge periods compared, %0d status reads compared (%0d with TRIM_SETTLED set), converged at decision %0d, %0d mismatches (%0d of them verdicts)",
           name, u_dut.u_opt_ref.group_cnt, u_dut.u_opt_ref.start_cnt,
           u_dut.u_opt_ref.lead_checked, u_dut.u_opt_ref.pair_cnt, u_dut.u_opt_ref.decision_cnt,
           u_dut.u_opt_ref.inconclusive_cnt, u_dut.u_opt_ref.flagged_cnt,
           u_dut.u_opt_ref.certain_flag_cnt, u_dut.u_opt_ref.load_flag_cnt,
           u_dut.u_opt_ref.undetected_flag_cnt, u_dut.u_opt_ref.drop_cnt,
           u_dut.u_opt_ref.skip_cnt, u_dut.u_opt_ref.clamped_cnt, u_dut.u_opt_ref.backoff_cnt,
           u_dut.u_opt_ref.edges_checked, u_dut.u_opt_ref.status_checked,
           u_dut.u_opt_ref.settled_checked, u_dut.u_opt_ref.converged_decision,
           u_dut.u_opt_ref.mismatch_cnt, u_dut.u_opt_ref.verdict_mismatch_cnt);
  tb_check(u_dut.u_opt_ref.mismatch_cnt == 0,
           $sformatf("%0d optimizer model mismatches", u_dut.u_opt_ref.mismatch_cnt));
  $display("%s: model compared %0d PE_SUM and %0d PE_LOADC reads, %0d of the latter exact, worst %0d",
           name, u_dut.u_opt_ref.sum_checked, u_dut.u_opt_ref.loadc_checked,
           u_dut.u_opt_ref.loadc_exact, u_dut.u_opt_ref.loadc_worst);
  tb_check(u_dut.u_opt_ref.no_readback_cnt == 0,
           $sformatf("%0d verdicts without a PE_STATUS readback", u_dut.u_opt_ref.no_readback_cnt));
  tb_check(int'(decisions[15:0]) == u_dut.u_opt_ref.decision_cnt,
           $sformatf("OPT_DECISIONS %0d, model %0d", decisions[15:0], u_dut.u_opt_ref.decision_cnt));
  tb_check(status[BVR_OPT_CONVERGED_LSB] == u_dut.u_opt_ref.converged,
           $sformatf("OPT_STATUS converged %0d, model %0d", status[BVR_OPT_CONVERGED_LSB],
                     u_dut.u_opt_ref.converged));
  tb_check(status[BVR_OPT_TRIM_SETTLED_LSB] == u_dut.u_opt_ref.trim_settled,
           $sformatf("OPT_STATUS trim settled %0d, model %0d", status[BVR_OPT_TRIM_SETTLED_LSB],
                     u_dut.u_opt_ref.trim_settled));
  if (opt_converged_decisions >= 0)
    tb_check(opt_converged_decisions == u_dut.u_opt_ref.converged_decision,
             $sformatf("OPT_DECISIONS %0d at the first CONVERGED reading, model converged at decision %0d",
                       opt_converged_decisions, u_dut.u_opt_ref.converged_decision));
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
  real         settled_ms;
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
  opt_wait_converged(name, enabled_at, limit_s, conv_cycles);
  conv_ms = (conv_cycles < 0) ? -1.0 : 1.0e3 * real'(conv_cycles) / CYCLES_PER_S;
  if ($value$plusargs("TRIM_SETTLED_MS=%d", limit_ms)) opt_wait_settled(name, enabled_at, limit_ms);
  opt_poll_start(name);
  if (full) begin
    hold_from = enabled_at + longint'((OPT_FULL_S - OPT_HOLD_S) * CYCLES_PER_S);
    if (cycle_count < hold_from) wait_cycles(int'(hold_from - cycle_count));
  end

  opt_measure(amps, OPT_HOLD_S, pin_avg, pin_min, excess_pct);
  opt_poll_on = 1'b0;
  apb_read(BVR_REG_OPT_DECISIONS, data);
  opt_show_dead_times(name, amps);
  settled_ms = (opt_settled_at < 0) ? -1.0 : 1.0e3 * real'(opt_settled_at - enabled_at) / CYCLES_PER_S;
  $display("RESULT %s: load %.0f A, input power %.4f W, grid minimum %.4f W, excess %.3f %%, converged after %.1f ms, %0d decisions, hold %.0f ms ending %.1f ms after OPT_EN, %0d decisions at convergence, trim settled first after %.1f ms, trim settled in %0d of %0d polls after convergence",
           name, amps, pin_avg, pin_min, excess_pct, conv_ms, data[15:0], OPT_HOLD_S * 1.0e3,
           1.0e3 * real'(cycle_count - enabled_at) / CYCLES_PER_S, opt_converged_decisions,
           settled_ms, opt_settled_polls, opt_hold_polls);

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
