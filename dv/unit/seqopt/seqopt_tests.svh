// =============================================================================
// seqopt_tests.svh : directed and random tests of the harness
// =============================================================================

// ---------------------------------------------------------------------------
// Soft start, slew in regulation, disable
// ---------------------------------------------------------------------------
task automatic err_sample(int r, int code, int duty_now);
  verr[r]    = 8'(code);
  duty[r]    = 14'(duty_now);
  err_vld[r] = 1'b1;
  step();
  err_vld[r] = 1'b0;
  step(20);
endtask

// Enable every rail and feed zero-error samples until all regulate
task automatic start_rails(int max_periods);
  bit all_regulate;
  sync_rail_en = '1;
  regs_rail_en = '1;
  for (int i = 0; i < max_periods * PERIOD; i++) begin
    all_regulate = 1'b1;
    for (int r = 0; r < RAILS; r++) if (state_of(r) != REGULATE) all_regulate = 1'b0;
    if (all_regulate) break;
    for (int r = 0; r < RAILS; r++) verr[r] = '0;
    err_vld = (i % 7 == 0) ? '1 : '0;
    step();
  end
  err_vld = '0;
  for (int r = 0; r < RAILS; r++) expect_eq("state after start", state_of(r), REGULATE);
endtask

task automatic test_seq_soft_start();
  int ss_periods[RAILS];
  bit in_regulate[RAILS];
  bit started[RAILS];
  int all_regulate;

  for (int r = 0; r < RAILS; r++) begin
    target[r] = 10'(12 + 5 * r);
    slew[r] = 8'd3;
    ss_periods[r] = 0;
    in_regulate[r] = 0;
    started[r] = 0;
  end
  step(7);

  // No start before a sample taken while enabled
  for (int r = 0; r < RAILS; r++) err_sample(r, 0, 1000);
  sync_rail_en = '1;
  regs_rail_en = '1;
  step(3);
  for (int r = 0; r < RAILS; r++) expect_eq("state before a fresh sample", state_of(r), OFF);

  // Zero samples from here on. The rail starts on the first and regulates
  // on the first sample after the boundary that closes a whole period at the
  // target, one boundary after the code arrives.
  all_regulate = 0;
  for (int i = 0; i < 200 * PERIOD && all_regulate < RAILS; i++) begin
    for (int r = 0; r < RAILS; r++) begin
      if (state_of(r) == SOFT_START && !started[r]) begin
        started[r] = 1;
        expect_eq("vset at the start", vset_of(r), 0);
      end
      if (state_of(r) == SOFT_START && period) ss_periods[r]++;
      if (state_of(r) == REGULATE && !in_regulate[r]) begin
        in_regulate[r] = 1;
        all_regulate++;
        expect_eq("boundaries in soft start", ss_periods[r], 3 * int'(target[r]) + 1);
        expect_eq("vset at regulate", vset_of(r), int'(target[r]));
      end
      if (state_of(r) == SOFT_START && ss_periods[r] > 0 && !period)
        expect_eq("soft-start count", nact_of(r), n_full(r));
      verr[r] = '0;
    end
    err_vld = (i % 7 == 0) ? '1 : '0;
    step();
  end
  err_vld = '0;
  if (all_regulate != RAILS) fail("rails did not reach regulation");

  // Lower the target by 2 mV
  past_boundary();
  for (int r = 0; r < RAILS; r++) target[r] = target[r] - 10'd2;
  repeat (2) past_boundary();
  for (int r = 0; r < RAILS; r++)
    expect_eq("vset two boundaries on", vset_of(r), int'(target[r]) + 2);
  past_boundary();
  for (int r = 0; r < RAILS; r++) expect_eq("vset one slew on", vset_of(r), int'(target[r]) + 1);
  repeat (3) past_boundary();
  for (int r = 0; r < RAILS; r++) begin
    expect_eq("vset at new target", vset_of(r), int'(target[r]));
    expect_eq("regulating count", nact_of(r), n_full(r));
  end

  // Disable: state at once, phases at the boundary. The code holds until the
  // next error sample and then follows it.
  step(3);
  regs_rail_en = '0;
  step();
  for (int r = 0; r < RAILS; r++) begin
    expect_eq("state after disable", state_of(r), OFF);
    expect_eq("vset after disable", vset_of(r), int'(target[r]));
    expect_eq("count before boundary", nact_of(r), n_full(r));
  end
  for (int r = 0; r < RAILS; r++) begin
    err_sample(r, -3, 1000);
    expect_eq("vset tracking after disable", vset_of(r), int'(target[r]) - 6);
  end
  past_boundary();
  for (int r = 0; r < RAILS; r++) expect_eq("count after disable", nact_of(r), 0);
  expect_eq("phase enables after disable", int'(seq_phase_on), 0);

  // Pin and register bit are both needed
  sync_rail_en = '0;
  regs_rail_en = '1;
  step(5);
  for (int r = 0; r < RAILS; r++) expect_eq("state with pin low", state_of(r), OFF);
  sync_rail_en = '1;
  err_sample_all(0);
  for (int r = 0; r < RAILS; r++) expect_eq("state with both high", state_of(r), SOFT_START);
endtask

// ---------------------------------------------------------------------------
// Forced count, automatic shed and add, error band
// ---------------------------------------------------------------------------
task automatic test_seq_shed();
  int last_shed[RAILS];
  int want;

  for (int r = 0; r < RAILS; r++) begin
    target[r]   = 10'd3;
    dwell[r]    = 8'd4;
    add_thr[r]  = 10'd100;
    shed_thr[r] = 10'd80;
    irail[r]    = 13'sd10;
  end
  for (int r = 0; r < RAILS; r++) err_sample(r, 0, 1000);
  start_rails(40);

  // Forced count, clamped to the rail
  for (int r = 0; r < RAILS; r++) force_n[r] = 3'd1;
  past_boundary();
  for (int r = 0; r < RAILS; r++) expect_eq("forced 1", nact_of(r), 1);
  for (int r = 0; r < RAILS; r++) force_n[r] = 3'd7;
  past_boundary();
  for (int r = 0; r < RAILS; r++) expect_eq("forced 7", nact_of(r), n_full(r));
  for (int r = 0; r < RAILS; r++) force_n[r] = 3'd1;
  past_boundary();
  for (int r = 0; r < RAILS; r++) force_n[r] = 3'd0;
  past_boundary();
  for (int r = 0; r < RAILS; r++) expect_eq("manual full", nact_of(r), n_full(r));

  // Light load sheds one phase per dwell
  auto_shed = '1;
  for (int r = 0; r < RAILS; r++) last_shed[r] = period_count;
  for (int i = 0; i < 6 * 4 + 10; i++) begin
    int count_was[RAILS];
    for (int r = 0; r < RAILS; r++) count_was[r] = nact_of(r);
    past_boundary();
    for (int r = 0; r < RAILS; r++) begin
      if (nact_of(r) != count_was[r]) begin
        expect_eq("shed step", nact_of(r), count_was[r] - 1);
        expect_eq("shed spacing", period_count - last_shed[r], 4);
        last_shed[r] = period_count;
      end
    end
  end
  for (int r = 0; r < RAILS; r++) expect_eq("shed to one", nact_of(r), 1);

  // Heavy load adds back while N times ADD_THR is below the current
  for (int r = 0; r < RAILS; r++) irail[r] = 13'sd350;
  repeat (120) past_boundary();
  for (int r = 0; r < RAILS; r++) begin
    want = (n_full(r) < 4) ? n_full(r) : 4;
    expect_eq("added to", nact_of(r), want);
  end

  // Error outside the band restores every phase
  step(3);
  for (int r = 0; r < RAILS; r++) verr[r] = 8'hCE;
  err_vld = '1;
  step();
  err_vld = '0;
  past_boundary();
  for (int r = 0; r < RAILS; r++) expect_eq("error band", nact_of(r), n_full(r));

  // Inside the band the count is left alone
  for (int r = 0; r < RAILS; r++) begin
    verr[r] = 8'hF6;
    force_n[r] = 3'd2;
  end
  past_boundary();
  auto_shed = '0;
  for (int r = 0; r < RAILS; r++) expect_eq("forced 2", nact_of(r), 2);
endtask

// ---------------------------------------------------------------------------
// Fault latch, crowbar, clear and restart
// ---------------------------------------------------------------------------
// Zero-error samples while waiting, because a start needs one after a stop
task automatic wait_restart(int r);
  for (int i = 0; i < 18 * PERIOD && state_of(r) != SOFT_START; i++) begin
    err_vld[r] = (i % 16 == 0);
    verr[r]    = '0;
    step();
    err_vld[r] = 1'b0;
  end
endtask

task automatic test_seq_fault();
  for (int r = 0; r < RAILS; r++) begin
    target[r] = 10'd4;
    sync_rail_en = '1;

    // Off: only a stage fault is taken
    pulse_cause(r, FLT_OC);
    expect_eq("fault after OC in off", int'(fault_of(r)), 0);
    expect_eq("event after OC in off", int'(seq_fault_evt[r]), 0);
    pulse_cause(r, FLT_STAGE);
    expect_eq("fault after stage in off", int'(fault_of(r)), 1 << FLT_STAGE);
    expect_eq("state after stage in off", state_of(r), FAULT);
    expect_eq("event after stage", int'(seq_fault_evt[r]), 1);
    expect_eq("all-off after stage", int'(seq_all_off[r]), 1);
    step();
    expect_eq("event is a pulse", int'(seq_fault_evt[r]), 0);
    clear_faults(r, 8'hFF);
    expect_eq("state after clear in off", state_of(r), OFF);

    // Overvoltage alone crowbars, here on a full-scale sample because the
    // code is still below the target
    regs_rail_en[r] = 1'b1;
    wait_restart(r);
    expect_eq("state after enable", state_of(r), SOFT_START);
    past_boundary();
    err_sample(r, 127, 1000);
    pulse_cause(r, FLT_OV);
    expect_eq("state after OV", state_of(r), FAULT);
    expect_eq("crowbar after OV", int'(seq_crowbar[r]), 1);
    expect_eq("all-off after OV", int'(seq_all_off[r]), 0);
    begin
      int held;
      held = vset_of(r);
      err_sample(r, 20, 1000);
      expect_eq("vset held under the crowbar", vset_of(r), held);
    end
    past_boundary();
    expect_eq("count in fault", nact_of(r), 0);

    // In fault only a stage fault adds a cause
    pulse_cause(r, FLT_UV);
    expect_eq("fault after UV in fault", int'(fault_of(r)), 1 << FLT_OV);
    pulse_cause(r, FLT_STAGE);
    expect_eq("fault after stage in fault", int'(fault_of(r)), (1 << FLT_OV) | (1 << FLT_STAGE));
    expect_eq("crowbar with stage", int'(seq_crowbar[r]), 0);
    expect_eq("all-off with stage", int'(seq_all_off[r]), 1);
    begin
      int held;
      held = vset_of(r);
      err_sample(r, 20, 1000);
      expect_eq("vset tracking with gates off", vset_of(r), held + 40);
    end

    // An event wins over a clear in the same cycle
    fault_clr[r] = 8'hFF;
    prot_fault[r][3] = 1'b1;
    step();
    fault_clr[r]  = '0;
    prot_fault[r] = '0;
    expect_eq("fault after clear with event", int'(fault_of(r)), 1 << FLT_STAGE);
    expect_eq("no event for a held cause", int'(seq_fault_evt[r]), 0);

    // Partial clear keeps the fault
    clear_faults(r, 8'h01);
    expect_eq("state after partial clear", state_of(r), FAULT);
    clear_faults(r, 8'h08);
    expect_eq("state after full clear", state_of(r), OFF);

    // The restart waits 16 period boundaries
    for (int i = 0; i < 15 * PERIOD; i++) step();
    expect_eq("held off after the clear", state_of(r), OFF);
    wait_restart(r);
    expect_eq("restart", state_of(r), SOFT_START);

    // Remaining causes while running
    for (int c = FLT_OC; c < FLT_ERR_FROZEN; c++) begin
      if (c == FLT_OV || c == FLT_STAGE) continue;
      step(5);
      pulse_cause(r, c);
      expect_eq($sformatf("fault for cause %0d", c), int'(fault_of(r)), 1 << c);
      expect_eq($sformatf("all-off for cause %0d", c), int'(seq_all_off[r]), 1);
      clear_faults(r, 8'(1 << c));
      wait_restart(r);
    end

    regs_rail_en[r] = 1'b0;
    step(2);
    expect_eq("state at end", state_of(r), OFF);
  end
endtask

// ---------------------------------------------------------------------------
// Random traffic on the store against the model
// ---------------------------------------------------------------------------
task automatic test_dtopt_random();
  int steps = 0;

  for (int r = 0; r < RAILS; r++) begin
    int base;
    base      = $urandom_range(50, 200);
    thr[r][1] = 13'(base);
    thr[r][2] = 13'(base + $urandom_range(20, 250));
    thr[r][3] = 13'(int'(thr[r][2]) + $urandom_range(20, 250));
    hyst[r]   = 13'($urandom_range(0, 40));
    for (int b = 0; b < 4; b++) table_val[r][b] = 16'($urandom());
    irail[r] = 13'sd0;
  end
  check_store = 1'b1;

  for (int i = 0; i < 4000 * PERIOD; i++) begin
    step();
    dt_wr    = '0;
    floor_wr = '0;
    shoot    = '0;

    // Software writes land in the boundary cycle
    if (period) begin
      for (int p = 0; p < PHASES; p++) begin
        if ($urandom_range(0, 7) == 0) begin
          dt_wr[p] = 1'b1;
          dt_lh[p] = 8'($urandom());
          dt_hl[p] = 8'($urandom());
        end
        if ($urandom_range(0, 9) == 0) begin
          floor_wr[p] = 1'b1;
          floor_lh[p] = ($urandom_range(0, 2) == 0) ? 8'($urandom_range(190, 255)) :
              8'($urandom_range(0, 120));
          floor_hl[p] = ($urandom_range(0, 2) == 0) ? 8'($urandom_range(190, 255)) :
              8'($urandom_range(0, 120));
        end
      end
      if ($urandom_range(0, 31) == 0) backoff = 8'($urandom_range(0, 40));
      if ($urandom_range(0, 63) == 0) begin
        table_val[$urandom_range(0, RAILS-1)][$urandom_range(0, 3)] = 16'($urandom());
      end
      if ($urandom_range(0, 15) == 0) irail_slot = $urandom_range(0, PERIOD - 1);
    end

    for (int p = 0; p < PHASES; p++) if ($urandom_range(0, 149) == 0) shoot[p] = 1'b1;

    for (int r = 0; r < RAILS; r++) begin
      int next;
      next = int'(irail[r]) + $urandom_range(0, 40) - 20;
      if ($urandom_range(0, 199) == 0) next = $urandom_range(0, 900) - 50;
      if (next < -100) next = -100;
      if (next > 900) next = 900;
      irail[r] = 13'(next);
    end
    steps++;
  end
  step(2);
  check_store = 1'b0;
  if (steps == 0) fail("no traffic");
endtask

// ---------------------------------------------------------------------------
// Shoot-through up to the 205 ceiling
// ---------------------------------------------------------------------------
task automatic shoot_at(int p);
  do step(); while (period);
  shoot[p] = 1'b1;
  step();
  shoot[p] = 1'b0;
  past_boundary();
endtask

// Waits past the start of a cycle latched after the last boundary
task automatic wait_fresh_start(int p);
  bit latched = 1'b0;
  while (!(latched && dpwm_start[p])) begin
    if (dpwm_latch[p]) latched = 1'b1;
    step();
  end
  step();
endtask

task automatic test_dtopt_ceiling();
  check_store = 1'b1;
  for (int r = 0; r < RAILS; r++) target[r] = 10'd2;
  for (int r = 0; r < RAILS; r++) err_sample(r, 0, 1000);
  start_rails(40);

  for (int r = 0; r < RAILS; r++) begin
    int p;
    p = (r == 0) ? 1 : 5;
    expect_eq("state before shoot", state_of(r), REGULATE);

    // From 205 with floor 0, the first event raises the floor to 205
    shoot_at(p);
    expect_eq("floor raised", int'(opt_floor_lh[p*8+:8]), DT_MAX);
    expect_eq("no fault yet", int'(fault_of(r)), 0);

    // A repeat before a fresh cycle starts is held, and one after it finds no
    // room left, latched a cycle after the pulse
    shoot_at(p);
    expect_eq("state after a held event", state_of(r), REGULATE);
    expect_eq("no fault from a held event", int'(fault_of(r)), 0);
    wait_fresh_start(p);
    shoot_at(p);
    step();
    expect_eq("state after ceiling", state_of(r), FAULT);
    expect_eq("shoot cause", int'(fault_of(r)), 1 << FLT_SHOOT);
    expect_eq("all-off at ceiling", int'(seq_all_off[r]), 1);
    clear_faults(r, 8'hFF);

    // Software lowers the floors and the live value
    to_boundary();
    floor_wr[p] = 1'b1;
    floor_lh[p] = 8'd0;
    floor_hl[p] = 8'd0;
    dt_wr[p]    = 1'b1;
    dt_lh[p]    = 8'd100;
    dt_hl[p]    = 8'd3;
    step();
    floor_wr[p] = 1'b0;
    dt_wr[p]    = 1'b0;
    expect_eq("written LH", int'(opt_dt_lh[p*8+:8]), 100);
    expect_eq("written HL at hard floor", int'(opt_dt_hl[p*8+:8]), HARD_FLOOR);

    // Back-off from a written value, flagged by the first cycle that ran it
    wait_fresh_start(p);
    step(3);
    shoot_at(p);
    expect_eq("backed-off LH", int'(opt_dt_lh[p*8+:8]), 100 + int'(backoff));
    expect_eq("raised LH floor", int'(opt_floor_lh[p*8+:8]), 100 + int'(backoff));

    // A floor write of 230 saturates, and an event in the same boundary faults
    repeat (24) past_boundary();
    to_boundary();
    floor_wr[p] = 1'b1;
    floor_lh[p] = 8'd230;
    floor_hl[p] = 8'd230;
    shoot[p]    = 1'b1;
    step();
    floor_wr[p] = 1'b0;
    shoot[p]    = 1'b0;
    expect_eq("saturated floor", int'(opt_floor_hl[p*8+:8]), DT_MAX);
    expect_eq("fault pulse", int'(opt_shoot_fault[r]), 1);
    step();
    expect_eq("shoot cause again", int'(fault_of(r)), 1 << FLT_SHOOT);
    clear_faults(r, 8'hFF);
  end
  step(2);
  check_store = 1'b0;
endtask

// ---------------------------------------------------------------------------
// Frozen error channel: one nonzero code while the duty walks away
// ---------------------------------------------------------------------------

task automatic test_seq_frozen();
  int d;
  for (int r = 0; r < RAILS; r++) begin
    target[r] = 10'd4;
    slew[r]   = 8'd1;
  end
  step(7);
  for (int r = 0; r < RAILS; r++) err_sample(r, 0, 1000);
  start_rails(40);
  for (int i = 0; i < 10 * PERIOD; i++) step();

  for (int r = 0; r < RAILS; r++) begin
    expect_eq("state before the frozen code", state_of(r), REGULATE);

    // Changing codes never trip, whatever the duty does
    d = 1000;
    for (int i = 0; i < 60; i++) begin
      d += 20;
      err_sample(r, (i % 2 != 0) ? -3 : -2, d);
    end
    expect_eq("changing codes", int'(fault_of(r)), 0);

    // A zero code never trips
    for (int i = 0; i < 60; i++) begin
      d -= 20;
      err_sample(r, 0, d);
    end
    expect_eq("zero code", int'(fault_of(r)), 0);

    // The averaged duty settles at 1000 under a zero code
    for (int i = 0; i < 80; i++) err_sample(r, 0, 1000);

    // One code while the duty sits 250 ticks away is allowed, and so is a
    // one-sample kick of 4000 ticks
    err_sample(r, -3, 1000);
    err_sample(r, -3, 5000);
    for (int i = 0; i < 100; i++) err_sample(r, -3, 1250);
    expect_eq("duty held 250 ticks away", int'(fault_of(r)), 0);

    // 300 ticks away trips once the average has passed 256 for 12 samples
    for (int i = 0; i < 80; i++) err_sample(r, 0, 1000);
    err_sample(r, -3, 1000);
    for (int i = 0; i < 25; i++) err_sample(r, -3, 1300);
    expect_eq("average still inside the limit", int'(fault_of(r)), 0);
    for (int i = 0; i < 20; i++) err_sample(r, -3, 1300);
    step(2);
    expect_eq("duty held 300 ticks away", int'(fault_of(r)), 1 << FLT_ERR_FROZEN);
    expect_eq("all-off on a frozen code", int'(seq_all_off[r]), 1);
    clear_faults(r, 8'(1 << FLT_ERR_FROZEN));
    for (int i = 0; i < 40 * PERIOD; i++) begin
      err_vld[r] = (i % 7 == 0);
      verr[r]    = '0;
      step();
    end
    err_vld[r] = 1'b0;

    // A set-point ramp restarts the reference on every sample
    expect_eq("state after restart", state_of(r), REGULATE);
    target[r] = 10'd200;
    for (int i = 0; i < 40; i++) err_sample(r, -3, 1000 + 40 * i);
    expect_eq("ramp with a steady tracking error", int'(fault_of(r)), 0);
    target[r] = 10'd4;
  end
endtask

// ---------------------------------------------------------------------------
// Set point tracking while stopped, and the compensator preset
// ---------------------------------------------------------------------------
function automatic int ideal_duty(int mv, int vin_code);
  int duty;
  if (mv == 0) return 0;
  if (vin_code == 0) return 16383;
  duty = (mv * 5120 + vin_code / 2) / vin_code;
  return (duty > 16383) ? 16383 : duty;
endfunction

// One error sample on every rail in the same cycle
task automatic err_sample_all(int code);
  for (int r = 0; r < RAILS; r++) begin
    verr[r]    = 8'(code);
    err_vld[r] = 1'b1;
  end
  step();
  err_vld = '0;
  step(20);
endtask

// Tolerance on the ideal duty, compared after DT_LH of the first phase in the
// cycle that decided the start
task automatic expect_near(string what, int r, int got, int ideal);
  int tol;
  int want;
  tol  = 2 + ideal / 250;
  want = ideal - preset_dead[r];
  if (want < 0) want = 0;
  if (got < want - tol || got > want + tol)
    fail($sformatf("%s is %0d, expected %0d +- %0d", what, got, want, tol));
endtask

task automatic expect_near_dead(string what, int got, int ideal, int dead);
  int tol;
  int want;
  tol  = 2 + ideal / 250;
  want = ideal - dead;
  if (want < 0) want = 0;
  if (got < want - tol || got > want + tol)
    fail($sformatf("%s is %0d, expected %0d +- %0d", what, got, want, tol));
endtask

task automatic test_seq_track();
  int vins[3] = '{2500, 1000, 0};

  for (int r = 0; r < RAILS; r++) begin
    target[r] = 10'(600 + 100 * r);
    slew[r]   = 8'd1;
  end
  step(7);
  sync_rail_en = '1;
  regs_rail_en = '1;

  // Full-scale codes move the code by 254 mV each and hold the start
  for (int i = 0; i < 3; i++) err_sample_all(127);
  for (int r = 0; r < RAILS; r++) begin
    expect_eq("code after three full-scale samples", vset_of(r), 762);
    expect_eq("state on full-scale samples", state_of(r), OFF);
    expect_eq("presets before a start", preset_count[r], 0);
  end

  // A code inside the window lands on the output and the rail starts there
  err_sample_all(19);
  for (int r = 0; r < RAILS; r++) begin
    expect_eq("state after an in-window sample", state_of(r), SOFT_START);
    expect_eq("one preset", preset_count[r], 1);
    expect_eq("code at the preset", preset_vset[r], 800);
    expect_near("preset duty at 5 V", r, preset_duty[r], ideal_duty(800, 2500));
  end

  // Above the target the code ramps down at the slew
  past_boundary();
  for (int r = 0; r < RAILS; r++) expect_eq("first step down", vset_of(r), 799);
  repeat (2) past_boundary();
  for (int r = 0; r < RAILS; r++) expect_eq("third step down", vset_of(r), 797);

  // Saturation at both ends of the DAC
  regs_rail_en = '0;
  step();
  for (int i = 0; i < 4; i++) err_sample_all(-128);
  for (int r = 0; r < RAILS; r++) expect_eq("code floor", vset_of(r), 0);
  for (int i = 0; i < 5; i++) err_sample_all(127);
  for (int r = 0; r < RAILS; r++) expect_eq("code ceiling", vset_of(r), 1023);

  // Presets at other input voltages, a zero sample saturating
  foreach (vins[v]) begin
    vin = 12'(vins[v]);
    err_sample_all(-100 + 10 * v);
    regs_rail_en = '1;
    err_sample_all(0);
    step(8);
    for (int r = 0; r < RAILS; r++) begin
      expect_eq($sformatf("state at input code %0d", vins[v]), state_of(r), SOFT_START);
      expect_eq($sformatf("presets at input code %0d", vins[v]), preset_count[r], v + 2);
      expect_near($sformatf("preset duty at input code %0d", vins[v]), r, preset_duty[r],
                  ideal_duty(preset_vset[r], vins[v]));
    end
    regs_rail_en = '0;
    step();
  end
  vin = 12'd2500;
  step(8);

  // A fresh sample two codes below the code the previous one set marks a
  // loaded output, and the preset keeps DT_LH
  err_sample_all(0);
  err_sample_all(-2);
  regs_rail_en = '1;
  err_sample_all(-3);
  step(8);
  for (int r = 0; r < RAILS; r++) begin
    expect_eq("state on a falling output", state_of(r), SOFT_START);
    expect_eq("presets on a falling output", preset_count[r], 5);
    expect_near_dead("preset duty on a falling output", preset_duty[r],
                     ideal_duty(preset_vset[r], 2500), 0);
  end

  // One code is taken as noise
  regs_rail_en = '0;
  step();
  err_sample_all(0);
  regs_rail_en = '1;
  err_sample_all(-1);
  step(8);
  for (int r = 0; r < RAILS; r++) begin
    expect_eq("state on a steady output", state_of(r), SOFT_START);
    expect_eq("presets on a steady output", preset_count[r], 6);
    expect_near("preset duty on a steady output", r, preset_duty[r],
                ideal_duty(preset_vset[r], 2500));
  end

  // A falling sample right after a full-scale one is a catch-up, not a fall
  regs_rail_en = '0;
  step();
  err_sample_all(127);
  regs_rail_en = '1;
  err_sample_all(-20);
  step(8);
  for (int r = 0; r < RAILS; r++) begin
    expect_eq("state after a catch-up", state_of(r), SOFT_START);
    expect_eq("presets after a catch-up", preset_count[r], 7);
    expect_near("preset duty after a catch-up", r, preset_duty[r],
                ideal_duty(preset_vset[r], 2500));
  end
  regs_rail_en = '0;
  step();

  // A code of 0 gives a preset of 0, also on a zero input sample
  vin = 12'd0;
  for (int i = 0; i < 4; i++) err_sample_all(-128);
  err_sample_all(0);
  regs_rail_en = '1;
  err_sample_all(0);
  step(8);
  for (int r = 0; r < RAILS; r++) begin
    expect_eq("state at code 0 and input code 0", state_of(r), SOFT_START);
    expect_eq("presets at code 0", preset_count[r], 8);
    expect_eq("code at the preset", preset_vset[r], 0);
    expect_eq("preset duty at code 0 and input code 0", preset_duty[r], 0);
  end
  regs_rail_en = '0;
  step();

  // DT_LH loaded at the boundary that decides the start: the preset takes the
  // value of the deciding cycle, and the new one is live from the strobe on
  vin = 12'd2500;
  to_boundary();
  for (int r = 0; r < RAILS; r++) begin
    dt_wr[(r == 0) ? 0 : 4] = 1'b1;
    dt_lh[(r == 0) ? 0 : 4] = 8'd144;
    dt_hl[(r == 0) ? 0 : 4] = 8'd205;
  end
  step();
  dt_wr = '0;
  for (int i = 0; i < 3; i++) err_sample_all(127);
  err_sample_all(19);
  err_sample_all(0);
  regs_rail_en = '1;
  to_boundary();
  step(PERIOD - 1);
  for (int r = 0; r < RAILS; r++) verr[r] = '0;
  err_vld = '1;
  step();
  err_vld = '0;
  for (int r = 0; r < RAILS; r++) begin
    dt_wr[(r == 0) ? 0 : 4] = 1'b1;
    dt_lh[(r == 0) ? 0 : 4] = 8'd48;
  end
  step();
  dt_wr = '0;
  step(8);
  for (int r = 0; r < RAILS; r++) begin
    expect_eq("state after a start on a DT_LH load", state_of(r), SOFT_START);
    expect_eq("presets on a DT_LH load", preset_count[r], 9);
    expect_eq("DT_LH in the deciding cycle", preset_dead[r], 144);
    expect_eq("DT_LH after the start", int'(opt_dt_lh[((r == 0) ? 0 : 4)*8+:8]), 48);
    expect_near_dead("preset duty on a DT_LH load", preset_duty[r],
                     ideal_duty(preset_vset[r], 2500), 144);
  end
  regs_rail_en = '0;
  step();

  // DT_LH loaded at the boundary that brings the deciding sample: the start
  // waits until the new value has held for 5 cycles and takes it
  regs_rail_en = '1;
  to_boundary();
  for (int r = 0; r < RAILS; r++) begin
    verr[r] = '0;
    dt_wr[(r == 0) ? 0 : 4] = 1'b1;
    dt_lh[(r == 0) ? 0 : 4] = 8'd96;
  end
  err_vld = '1;
  step();
  err_vld = '0;
  dt_wr   = '0;
  step(4);
  for (int r = 0; r < RAILS; r++)
    expect_eq("state while a new DT_LH holds", state_of(r), OFF);
  step();
  for (int r = 0; r < RAILS; r++)
    expect_eq("state 5 cycles after a DT_LH load", state_of(r), SOFT_START);
  step();
  for (int r = 0; r < RAILS; r++) begin
    expect_eq("presets after a held DT_LH", preset_count[r], 10);
    expect_eq("DT_LH in the deciding cycle after a hold", preset_dead[r], 96);
    expect_near_dead("preset duty after a held DT_LH", preset_duty[r],
                     ideal_duty(preset_vset[r], 2500), 96);
  end
  regs_rail_en = '0;
  step();
endtask

// ---------------------------------------------------------------------------
// Soft-start exit on a charged output at the target
// ---------------------------------------------------------------------------
// The start sample puts the code on the target at once. A sample in the first
// period of soft start precedes switching and never counts, and neither does
// one in the period the phases first switch.
task automatic feed_until_boundary(int code);
  int i;
  i = 0;
  for (int r = 0; r < RAILS; r++) verr[r] = 8'(code);
  do begin
    err_vld = (i % 5 == 0) ? '1 : '0;
    i++;
    step();
  end while (!period);
  err_vld = '0;
  step();
endtask

// One sample on every rail, placed a few cycles after a boundary so that the
// start lands well inside a period
task automatic start_after_boundary();
  to_boundary();
  step(2);
  for (int r = 0; r < RAILS; r++) verr[r] = '0;
  err_vld = '1;
  step();
  err_vld = '0;
  step(5);
  for (int r = 0; r < RAILS; r++) begin
    expect_eq("state after the start", state_of(r), SOFT_START);
    expect_eq("code at the start", vset_of(r), 800);
    expect_eq("count before the first boundary", nact_of(r), 0);
  end
  to_boundary();
  step();
  for (int r = 0; r < RAILS; r++) expect_eq("count in soft start", nact_of(r), n_full(r));
endtask

task automatic test_seq_exit();
  for (int r = 0; r < RAILS; r++) begin
    target[r] = 10'd800;
    slew[r]   = 8'd1;
  end
  step(7);
  for (int i = 0; i < 3; i++) err_sample_all(127);
  err_sample_all(19);
  sync_rail_en = '1;
  regs_rail_en = '1;
  start_after_boundary();

  // Zero samples in the first switching period do not count
  feed_until_boundary(0);
  for (int r = 0; r < RAILS; r++)
    expect_eq("state after the first switching period", state_of(r), SOFT_START);

  // Samples two codes off hold soft start, a near one ends it
  feed_until_boundary(-2);
  for (int r = 0; r < RAILS; r++) expect_eq("state on a far sample", state_of(r), SOFT_START);
  err_sample_all(1);
  for (int r = 0; r < RAILS; r++) expect_eq("state on a near sample", state_of(r), REGULATE);

  // With only far samples the rail regulates 255 periods after that boundary
  regs_rail_en = '0;
  step();
  err_sample_all(0);
  regs_rail_en = '1;
  start_after_boundary();
  feed_until_boundary(3);
  for (int i = 0; i < 254; i++) feed_until_boundary(3);
  step(2);
  for (int r = 0; r < RAILS; r++) expect_eq("state before the timeout", state_of(r), SOFT_START);
  feed_until_boundary(3);
  step(2);
  for (int r = 0; r < RAILS; r++) expect_eq("state after the timeout", state_of(r), REGULATE);
  regs_rail_en = '0;
  step();
endtask

// ---------------------------------------------------------------------------
// OV on a rising soft-start ramp
// ---------------------------------------------------------------------------
// While the code rises towards the target, an OV cause is taken only when the
// latest sample shows the output above the target or reads full scale.
task automatic ov_ramp_expect(int r, int code, bit taken, string what);
  err_sample(r, code, 1000);
  pulse_cause(r, FLT_OV);
  expect_eq({what, ": state"}, state_of(r), taken ? FAULT : SOFT_START);
  expect_eq({what, ": fault"}, int'(fault_of(r)), taken ? (1 << FLT_OV) : 0);
  expect_eq({what, ": crowbar"}, int'(seq_crowbar[r]), taken ? 1 : 0);
endtask

task automatic ov_ramp_restart(int r);
  clear_faults(r, 8'hFF);
  for (int i = 0; i < 16 * PERIOD; i++) step();
  wait_restart(r);
  expect_eq("state after the restart", state_of(r), SOFT_START);
  past_boundary();
endtask

task automatic test_seq_ov_ramp();
  for (int r = 0; r < RAILS; r++) begin
    target[r] = 10'd800;
    slew[r]   = 8'd255;
  end
  step(7);
  sync_rail_en = '1;
  regs_rail_en = '1;
  for (int r = 0; r < RAILS; r++) begin
    wait_restart(r);
    expect_eq("state after enable", state_of(r), SOFT_START);
    past_boundary();

    // Far below the target the window decides
    ov_ramp_expect(r, 126, 1'b0, "252 mV above a code of a few mV");
    ov_ramp_expect(r, 127, 1'b1, "full scale");

    // Near the target the target decides
    target[r] = 10'(vset_of(r) + 40);
    ov_ramp_restart(r);
    target[r] = 10'(vset_of(r) + 40);
    step();
    ov_ramp_expect(r, 20, 1'b0, "output at the target");
    ov_ramp_expect(r, 21, 1'b1, "output 2 mV above the target");

    // In regulation the code alone decides
    clear_faults(r, 8'hFF);
    target[r] = 10'(vset_of(r));
    for (int i = 0; i < 16 * PERIOD; i++) step();
    for (int i = 0; i < 300 * PERIOD && state_of(r) != REGULATE; i++) begin
      err_vld[r] = (i % 16 == 0);
      verr[r]    = '0;
      step();
      err_vld[r] = 1'b0;
    end
    expect_eq("state before the OV in regulation", state_of(r), REGULATE);
    err_sample(r, 3, 1000);
    pulse_cause(r, FLT_OV);
    expect_eq("state after OV in regulation", state_of(r), FAULT);
    clear_faults(r, 8'hFF);
    regs_rail_en[r] = 1'b0;
    step(2);
  end
endtask
