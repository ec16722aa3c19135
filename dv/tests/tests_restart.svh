// =============================================================================
// tests_restart.svh : starts and restarts into a charged output
// =============================================================================

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
localparam real RESTART_LOAD_A    = 0.1;
localparam real RESTART_BAND_V    = 30.0e-3;
localparam real RESTART_IL_MIN_A  = -5.0;
localparam real RESTART_TRACK_V   = 6.0e-3;
localparam int  RESTART_SETTLE    = 200;
localparam int  RESTART_DELAY     = 1000;
localparam int  RESTART_HOLD      = 200;
localparam int  RESTART_FAULT_PH  = 3;
localparam real RESTART_NO_MIN    = 1.0e9;
localparam real HEAVY_LOAD_A      = 60.0;
localparam real HEAVY_COLLAPSE_V  = 0.3;
localparam int  HEAVY_MV          = 800;
localparam int  HEAVY_CUTS_MAX    = 6;

// -----------------------------------------------------------------------------
// Monitor
// -----------------------------------------------------------------------------
bit         restart_watch;
real        restart_il_min;
real        restart_il_max;
int         restart_il_phase;
bit         restart_crowbar_seen;
bit         restart_fault_seen;
bit         restart_started;
int         restart_vset_start;
real        restart_vout_start;
int         restart_preset;
real        restart_il_ramp;
real        restart_il_period;
logic [1:0] restart_state_q;
bit         restart_trace;

initial begin
  restart_watch = 1'b0;
  restart_trace = $test$plusargs("RESTART_TRACE");
end

always @(posedge clk) begin
  if (restart_watch) begin
    for (int p = 0; p < 6; p++) begin
      if (u_plant.il[p] < restart_il_min) begin
        restart_il_min   = u_plant.il[p];
        restart_il_phase = p;
      end
      if (u_plant.il[p] > restart_il_max) restart_il_max = u_plant.il[p];
    end
    if (u_dut.bvr_seq_crowbar[0]) restart_crowbar_seen = 1'b1;
    if (rail_state(0) == BVR_RAIL_FAULT && restart_state_q != BVR_RAIL_FAULT)
      restart_fault_seen = 1'b1;
    if (!restart_started && restart_state_q == BVR_RAIL_OFF &&
        rail_state(0) == BVR_RAIL_SOFT_START) begin
      restart_started    = 1'b1;
      restart_vset_start = int'(bvr_vset_code_o[9:0]);
      restart_vout_start = u_plant.vout[0];
    end
    if (restart_state_q == BVR_RAIL_SOFT_START && rail_state(0) == BVR_RAIL_REGULATE)
      restart_il_ramp = restart_il_min;
    if (u_dut.bvr_seq_preset[0]) restart_preset = int'(u_dut.bvr_seq_preset_duty[13:0]);
    if (restart_trace && u_dut.bvr_dpwm_period === 1'b1) begin
      $display("[%0d] state %0d vset %0d duty %0d vout %.4f lowest %.2f A", cycle_count,
               rail_state(0), bvr_vset_code_o[9:0], u_dut.bvr_comp_duty[13:0], u_plant.vout[0],
               restart_il_period);
      restart_il_period = RESTART_NO_MIN;
    end
    for (int p = 0; p < 6; p++)
      if (u_plant.il[p] < restart_il_period) restart_il_period = u_plant.il[p];
  end
  restart_state_q <= rail_state(0);
end

task automatic restart_watch_begin();
  restart_il_min       = RESTART_NO_MIN;
  restart_il_max       = -RESTART_NO_MIN;
  restart_il_period    = RESTART_NO_MIN;
  restart_il_phase     = 0;
  restart_crowbar_seen = 1'b0;
  restart_fault_seen   = 1'b0;
  restart_started      = 1'b0;
  restart_vset_start   = 0;
  restart_vout_start   = 0.0;
  restart_preset       = 0;
  restart_il_ramp      = RESTART_NO_MIN;
  vout_window_clear();
  restart_watch = 1'b1;
endtask

// -----------------------------------------------------------------------------
// Start monitor, one rail
// -----------------------------------------------------------------------------
// Lowest output before REGULATE, output range from the cycle the rail enters
// REGULATE, and the highest current of the rail's phases.
bit  start_on;
int  start_watched;
bit  start_regulating;
real start_low;
real start_reg_low;
real start_reg_high;
real start_il_high;

initial start_on = 1'b0;

always @(posedge clk) begin
  if (start_on) begin
    if (!start_regulating && rail_state(start_watched) == BVR_RAIL_REGULATE) start_regulating = 1'b1;
    if (start_regulating) begin
      if (u_plant.vout[start_watched] < start_reg_low) start_reg_low = u_plant.vout[start_watched];
      if (u_plant.vout[start_watched] > start_reg_high) start_reg_high = u_plant.vout[start_watched];
    end else if (u_plant.vout[start_watched] < start_low) begin
      start_low = u_plant.vout[start_watched];
    end
    for (int p = 0; p < 6; p++)
      if (u_plant.rail_of[p] == start_watched && u_plant.il[p] > start_il_high)
        start_il_high = u_plant.il[p];
  end
end

task automatic start_watch_begin(int rail);
  start_watched    = rail;
  start_regulating = 1'b0;
  start_low        = RESTART_NO_MIN;
  start_reg_low    = RESTART_NO_MIN;
  start_reg_high   = -RESTART_NO_MIN;
  start_il_high    = -RESTART_NO_MIN;
  start_on         = 1'b1;
endtask

// One result line, and the 30 mV band from the cycle of REGULATE on
task automatic start_watch_end(int mv, bit check_band_30, string what);
  real target;
  start_on = 1'b0;
  target   = 1.0e-3 * real'(mv);
  $display("RESULT %s: lowest output %.4f V before REGULATE, %.4f to %.4f V from REGULATE, highest phase current %.2f A",
           what, start_low, start_reg_low, start_reg_high, start_il_high);
  tb_check(start_regulating, $sformatf("%s: REGULATE never reached", what));
  if (check_band_30)
    tb_check(start_reg_low >= target - RESTART_BAND_V && start_reg_high <= target + RESTART_BAND_V,
             $sformatf("%s: output %.4f to %.4f V from REGULATE, outside %.0f mV of %.3f V", what,
                       start_reg_low, start_reg_high, 1.0e3 * RESTART_BAND_V, target));
endtask

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------
// The output may move from its charged level to the target, so the band runs
// from the lower of the two minus 30 mV to the higher plus 30 mV.
task automatic restart_check(real v_from, int mv, string what);
  real v_to;
  real low_lim;
  real high_lim;

  restart_watch = 1'b0;
  v_to     = 1.0e-3 * real'(mv);
  low_lim  = ((v_from < v_to) ? v_from : v_to) - RESTART_BAND_V;
  high_lim = ((v_from > v_to) ? v_from : v_to) + RESTART_BAND_V;

  $display("[%0d] %s: output %.4f V at the start, soft start from %0d mV, vout %.4f to %.4f V",
           cycle_count, what, restart_vout_start, restart_vset_start, vout_low[0], vout_high[0]);
  $display("[%0d] %s: preset duty %0d ticks", cycle_count, what, restart_preset);
  $display("[%0d] %s: lowest phase current %.2f A up to REGULATE, %.2f A on phase %0d overall",
           cycle_count, what, restart_il_ramp, restart_il_min, restart_il_phase);

  tb_check(restart_started, $sformatf("%s: soft start never began", what));
  tb_check(!restart_fault_seen, $sformatf("%s: rail faulted", what));
  tb_check(!restart_crowbar_seen, $sformatf("%s: crowbar fired", what));
  tb_check(restart_il_min >= RESTART_IL_MIN_A,
           $sformatf("%s: phase %0d current down to %.2f A", what, restart_il_phase,
                     restart_il_min));
  tb_check(vout_low[0] >= low_lim && vout_high[0] <= high_lim,
           $sformatf("%s: output %.4f to %.4f V outside %.4f to %.4f V", what, vout_low[0],
                     vout_high[0], low_lim, high_lim));
  tb_check((1.0e-3 * real'(restart_vset_start) - restart_vout_start <= RESTART_TRACK_V) &&
           (restart_vout_start - 1.0e-3 * real'(restart_vset_start) <= RESTART_TRACK_V),
           $sformatf("%s: soft start from %0d mV with the output at %.4f V", what,
                     restart_vset_start, restart_vout_start));
  check_no_fault(0, what);
endtask

task automatic restart_wait_regulate(real v_from, int mv, string what);
  longint limit;
  longint distance;

  distance = longint'(v_from * 1.0e3) - longint'(mv);
  if (distance < 0) distance = -distance;
  limit = cycle_count + (distance + 64'sd400) * PROT_PERIOD;
  while (rail_state(0) != BVR_RAIL_REGULATE) begin
    if (rail_state(0) == BVR_RAIL_FAULT) tb_fail($sformatf("%s: rail faulted", what));
    if (cycle_count > limit) tb_fail($sformatf("%s: no REGULATE within %0d periods", what,
                                               distance + 400));
    @(posedge clk);
  end
endtask

// -----------------------------------------------------------------------------
// Restart after a fault, output left charged
// -----------------------------------------------------------------------------
task automatic run_restart_charged(int mv);
  logic [31:0] data;
  real         v_clear;
  string       what;

  what = $sformatf("restart at %0d mV", mv);
  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  start_rail(0, mv);
  set_load(0, RESTART_LOAD_A);

  // The same window after a start from 0 V, for comparison only
  restart_watch_begin();
  wait_periods(RESTART_SETTLE);
  restart_watch = 1'b0;
  $display("[%0d] %s: lowest phase current %.2f A on phase %0d after the first start", cycle_count,
           what, restart_il_min, restart_il_phase);
  check_no_fault(0, what);

  // Stage fault turns every gate off
  inj_stage_fault[RESTART_FAULT_PH] = 1'b1;
  wait_cycles(6);
  inj_stage_fault[RESTART_FAULT_PH] = 1'b0;
  wait_periods(4);
  tb_check(rail_state(0) == BVR_RAIL_FAULT, $sformatf("%s: no fault after the stage flag", what));
  tb_check(u_dut.bvr_seq_all_off[0] === 1'b1, $sformatf("%s: gates not all off", what));

  // Clear 1 ms later, with no discharge
  wait_periods(RESTART_DELAY);
  v_clear = u_plant.vout[0];
  $display("[%0d] %s: output %.4f V at the clear", cycle_count, what, v_clear);
  restart_watch_begin();
  start_watch_begin(0);
  apb_write(BVR_REG_FAULT0, 32'd1 << BVR_FLT_STAGE);
  apb_write(BVR_REG_IRQ_STATUS, 32'd1);
  apb_read(BVR_REG_FAULT0, data);
  tb_check(data == 32'd0, $sformatf("%s: FAULT0 reads 0x%02h after the clear", what, data));

  restart_wait_regulate(v_clear, mv, what);
  wait_periods(RESTART_HOLD);
  start_watch_end(mv, 1'b0, what);
  restart_check(v_clear, mv, what);
endtask

task automatic test_restart_800();
  run_restart_charged(800);
endtask

task automatic test_restart_1000();
  run_restart_charged(1000);
endtask

// -----------------------------------------------------------------------------
// Enable into a pre-charged output
// -----------------------------------------------------------------------------
task automatic run_precharged(int from_mv, int mv);
  real   v_from;
  string what;

  what   = $sformatf("start at %0d mV into %0d mV", mv, from_mv);
  v_from = 1.0e-3 * real'(from_mv);
  reset_dut(8);
  u_plant.precharge(0, v_from);
  set_load(0, RESTART_LOAD_A);
  wait_cycles(8);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  restart_watch_begin();
  start_watch_begin(0);
  prot_enable_rail(0, mv);
  restart_wait_regulate(v_from, mv, what);
  wait_periods(RESTART_HOLD);
  start_watch_end(mv, 1'b0, what);
  restart_check(v_from, mv, what);
endtask

task automatic test_precharge_500_800();
  run_precharged(500, 800);
endtask

task automatic test_precharge_1000_600();
  run_precharged(1000, 600);
endtask

// -----------------------------------------------------------------------------
// Start into a heavy load
// -----------------------------------------------------------------------------
// The load is switched on with the enable. Below 0.3 V it falls linearly to
// zero, because a constant current would pull an unpowered output below ground.
// A charged output at 60 A only lasts a few microseconds, so the rail starts
// while it is collapsing.
task automatic run_start_heavy(real v_from);
  logic [31:0] cuts_before;
  logic [31:0] cuts_after;
  int          cuts;
  string       what;

  what = $sformatf("start at %0d mV from %.1f V into %.0f A", HEAVY_MV, v_from, HEAVY_LOAD_A);
  reset_dut(8);
  u_load.collapse_v[0] = HEAVY_COLLAPSE_V;
  if (v_from > 0.0) u_plant.precharge(0, v_from);
  set_load(0, RESTART_LOAD_A);
  wait_periods(4);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  apb_read(BVR_REG_OC_CNT, cuts_before);

  restart_watch_begin();
  start_watch_begin(0);
  set_load(0, HEAVY_LOAD_A);
  prot_enable_rail(0, HEAVY_MV);
  restart_wait_regulate(v_from, HEAVY_MV, what);
  $display("[%0d] %s: REGULATE with vout %.4f V, output %.4f V at the start, soft start from %0d mV",
           cycle_count, what, u_plant.vout[0], restart_vout_start, restart_vset_start);
  wait_periods(RESTART_HOLD);
  $display("[%0d] %s: preset duty %0d ticks, vout %.4f to %.4f V from the start", cycle_count, what,
           restart_preset, vout_low[0], vout_high[0]);

  check_band(0, 1.0e-3 * real'(HEAVY_MV), LOOP_BAND_V, what);
  restart_watch = 1'b0;
  start_watch_end(HEAVY_MV, 1'b1, what);
  apb_read(BVR_REG_OC_CNT, cuts_after);
  cuts = int'(cuts_after[15:0]) - int'(cuts_before[15:0]);
  $display("[%0d] %s: %0d overcurrent cuts, highest phase current %.2f A", cycle_count, what, cuts,
           restart_il_max);

  tb_check(restart_started, $sformatf("%s: soft start never began", what));
  tb_check(!restart_fault_seen, $sformatf("%s: rail faulted", what));
  tb_check(!restart_crowbar_seen, $sformatf("%s: crowbar fired", what));
  if (v_from > 0.0) tb_check(cuts == 0, $sformatf("%s: %0d overcurrent cuts", what, cuts));
  else tb_check(cuts <= HEAVY_CUTS_MAX, $sformatf("%s: %0d overcurrent cuts", what, cuts));
endtask

task automatic test_start_heavy();
  run_start_heavy(0.0);
endtask

task automatic test_start_heavy_charged();
  run_start_heavy(0.8);
endtask

// -----------------------------------------------------------------------------
// Coefficient banks with different SHIFT values
// -----------------------------------------------------------------------------
// The reset bank and the same filter at half and a quarter of its gain, with
// SHIFT + 1 and SHIFT + 2, are committed in turn while regulating and under
// load steps at full and half gain, then once while the rail is in FAULT, so
// the restart presets with the new SHIFT. The banks share their poles, so a
// switch does not run one bank's history through another's poles. The
// compensator reference model checks every duty update.
localparam real SWITCH_LOW_A   = 10.0;
localparam real SWITCH_HIGH_A  = 30.0;
localparam int  SWITCH_COMMITS = 9;

task automatic switch_bank(int rail, logic [31:0] words[4], int variant);
  logic [15:0] a[3];
  logic [4:0]  shift;

  a[0]  = words[1][31:16];
  a[1]  = words[2][15:0];
  a[2]  = words[2][31:16];
  shift = words[3][4:0] + 5'(variant);
  for (int i = 0; i < 3; i++) a[i] = a[i] << variant;
  program_comp_words(rail, words[0], {a[0], words[1][15:0]}, {a[2], a[1]}, {27'd0, shift});
endtask

task automatic program_comp_words(int rail, logic [31:0] coef01, logic [31:0] coef23,
                                  logic [31:0] coef45, logic [31:0] shift);
  apb_write(rail_reg(rail, BVR_RREG_COEF01), coef01);
  apb_write(rail_reg(rail, BVR_RREG_COEF23), coef23);
  apb_write(rail_reg(rail, BVR_RREG_COEF45), coef45);
  apb_write(rail_reg(rail, BVR_RREG_COEF_SHIFT), shift);
  apb_write(BVR_REG_COMMIT, 32'd1 << rail);
endtask

task automatic test_comp_shift_switch();
  logic [31:0] words[4];
  logic [31:0] data;
  int          switches;
  int          checked;
  int          commits;

  if (!u_dut.u_comp_ref.enabled) tb_fail("comp_shift_switch needs +COMP_REF");
  prot_start(0);
  set_load(0, SWITCH_LOW_A);
  wait_periods(100);
  apb_read(rail_reg(0, BVR_RREG_COEF01), words[0]);
  apb_read(rail_reg(0, BVR_RREG_COEF23), words[1]);
  apb_read(rail_reg(0, BVR_RREG_COEF45), words[2]);
  apb_read(rail_reg(0, BVR_RREG_COEF_SHIFT), words[3]);
  switches = u_dut.u_comp_ref.bank_switches;
  checked  = u_dut.u_comp_ref.checked_cnt;
  commits  = 0;

  // While regulating, a load step with each commit to full or half gain
  for (int k = 0; k < SWITCH_COMMITS; k++) begin
    prot_wait_boundary();
    wait_cycles(k * 37 + $urandom_range(0, 7));
    switch_bank(0, words, (k + 1) % 3);
    commits++;
    if (k % 3 != 1) set_load(0, SWITCH_HIGH_A);
    wait_periods(60);
    if (k % 3 != 1) set_load(0, SWITCH_LOW_A);
    wait_periods(60);
    apb_read(BVR_REG_COMMIT, data);
    tb_check(data[0] === 1'b0, $sformatf("commit %0d still pending", k));
    check_no_fault(0, $sformatf("bank switch %0d", k));
  end

  // Commit while the rail is in FAULT, restart with a preset
  set_load(0, RESTART_LOAD_A);
  wait_periods(40);
  inj_stage_fault[RESTART_FAULT_PH] = 1'b1;
  wait_cycles(6);
  inj_stage_fault[RESTART_FAULT_PH] = 1'b0;
  wait_periods(4);
  tb_check(rail_state(0) == BVR_RAIL_FAULT, "no fault after the stage flag");
  switch_bank(0, words, 1);
  commits++;
  wait_periods(8);
  apb_read(BVR_REG_COMMIT, data);
  tb_check(data[0] === 1'b0, "commit in FAULT still pending");

  // Error codes of +2 and -2 in turn from the clear to the third sample of
  // soft start, so the first update after the preset sees a nonzero error
  // and both B0 and the preset sum of the new SHIFT reach the duty. The set
  // point tracks them to no net move while the rail is stopped.
  fork
    begin
      int sign;
      int after;
      sign  = 1;
      after = 0;
      while (after < 3) begin
        @(posedge clk);
        if (bvr_err_req_o[0]) begin
          u_err_adc.force_code(0, 2 * sign, 1);
          sign = -sign;
          if (rail_state(0) == BVR_RAIL_SOFT_START) after++;
        end
      end
    end
  join_none
  apb_write(BVR_REG_FAULT0, 32'd1 << BVR_FLT_STAGE);
  restart_wait_regulate(u_plant.vout[0], PROT_MV, "restart after the commit");
  wait_periods(60);
  set_load(0, SWITCH_HIGH_A);
  wait_periods(60);
  set_load(0, SWITCH_LOW_A);
  wait_periods(60);
  check_no_fault(0, "restart after the commit");

  $display("[%0d] comp_shift_switch: %0d commits, %0d bank switches and %0d duty updates compared",
           cycle_count, commits, u_dut.u_comp_ref.bank_switches - switches,
           u_dut.u_comp_ref.checked_cnt - checked);
  tb_check(u_dut.u_comp_ref.bank_switches - switches == commits,
           $sformatf("reference model saw %0d bank switches for %0d commits",
                     u_dut.u_comp_ref.bank_switches - switches, commits));
  tb_check(u_dut.u_comp_ref.checked_cnt - checked > 1000,
           $sformatf("only %0d duty updates compared", u_dut.u_comp_ref.checked_cnt - checked));
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
`define BVR_RESTART_TESTS \
  `BVR_TEST(restart_800) \
  `BVR_TEST(restart_1000) \
  `BVR_TEST(precharge_500_800) \
  `BVR_TEST(precharge_1000_600) \
  `BVR_TEST(start_heavy) \
  `BVR_TEST(start_heavy_charged) \
  `BVR_TEST(comp_shift_switch)
