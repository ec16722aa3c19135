// =============================================================================
// dtopt_tests.svh : directed and random optimizer tests
// =============================================================================

// Rail 1 stays off where a test follows one rail's groups
task automatic single_rail();
  @(posedge clk);
  cfg.rail_state[1] = 0;
endtask

task automatic enable_optimizer();
  @(posedge clk);
  cfg.en = 1;
endtask

// ---------------------------------------------------------------------------
// Inconclusive verdicts double the step until the first reversal
// ---------------------------------------------------------------------------
task automatic test_double();
  script = '{0, 0, 0, 0, 0, 0, 2, 2, 0, 0};
  single_rail();
  enable_optimizer();
  wait_starts(10);
  wait_verdicts(1);
  // Common mode alternates HL and LH, so each group shows 16, 32, 64, and
  // the inconclusive verdict at the largest step reverses to 32
  if (start_steps[0] != 16 || start_steps[2] != 32 || start_steps[4] != 64 || start_steps[6] != 32)
    fail($sformatf("HL steps %0d %0d %0d %0d", start_steps[0], start_steps[2], start_steps[4],
                   start_steps[6]));
  // The reversal halves the step again
  if (start_steps[8] != 16) fail($sformatf("HL step after reversal %0d", start_steps[8]));
endtask

// ---------------------------------------------------------------------------
// Accepts in one direction double, a reversal halves
// ---------------------------------------------------------------------------
task automatic test_reverse();
  cfg.step_max = 128;
  script = '{1, 0, 1, 0, 1, 0, 2, 0, 1};
  single_rail();
  enable_optimizer();
  wait_starts(9);
  wait_verdicts(1);
  // HL group: the second accept doubles after it, the reversal at 64 halves
  if (start_steps[0] != 16 || start_steps[2] != 16 || start_steps[4] != 32 || start_steps[6] != 64 ||
      start_steps[8] != 32)
    fail($sformatf("HL steps %0d %0d %0d %0d %0d", start_steps[0], start_steps[2], start_steps[4],
                   start_steps[6], start_steps[8]));
  if (live_of(1) != DT_MAX - 16 - 16 - 32 + 32) fail($sformatf("HL edge after accepts %0d", live_of(1)));
endtask

// ---------------------------------------------------------------------------
// Inconclusive after an accept doubles until the first reversal
// ---------------------------------------------------------------------------
task automatic test_accept_inconclusive();
  script = '{1, 0, 0, 0, 1, 0, 2, 0, 0};
  single_rail();
  enable_optimizer();
  wait_starts(9);
  wait_verdicts(1);
  // HL group: accept at 16, inconclusive doubles, accept doubles, reversal
  if (start_steps[0] != 16 || start_steps[2] != 16 || start_steps[4] != 32 || start_steps[6] != 64 ||
      start_steps[8] != 32)
    fail($sformatf("HL steps %0d %0d %0d %0d %0d", start_steps[0], start_steps[2], start_steps[4],
                   start_steps[6], start_steps[8]));
  // LH group: inconclusive at 64 is a reversal, and so is the one after it
  if (start_steps[1] != 16 || start_steps[3] != 32 || start_steps[5] != 64 || start_steps[7] != 32)
    fail($sformatf("LH steps %0d %0d %0d %0d", start_steps[1], start_steps[3], start_steps[5],
                   start_steps[7]));
  if (live_of(1) != DT_MAX - 16 - 32) fail($sformatf("HL edge after accepts %0d", live_of(1)));
  if (live_of(0) != DT_MAX) fail($sformatf("LH edge moved to %0d", live_of(0)));
endtask

// ---------------------------------------------------------------------------
// A clamped B setting skips the group and reverses it
// ---------------------------------------------------------------------------
task automatic test_skip();
  for (int p = 0; p < PHASES; p++) begin
    write_floor(p, 100, 100);
    write_dt(p, 100, 100);
    wait_periods(1);
  end
  script = '{2, 2, 2, 2};
  enable_optimizer();
  wait_starts(2);
  if (model.skips < 2) fail($sformatf("%0d skips", model.skips));
  wait_verdicts(2);
  for (int e = 0; e < EDGES; e++) if (live_of(e) < 100) fail("edge below the floor after a skip");
endtask

// ---------------------------------------------------------------------------
// Convergence from the power-on setting, common mode then trim
// ---------------------------------------------------------------------------
task automatic test_converge();
  int limit = 12000;
  cfg.conv_r = 2;
  enable_optimizer();
  while (limit > 0 && trim_settled != {RAILS{1'b1}}) begin
    wait_periods(1);
    limit--;
  end
  if (converged != {RAILS{1'b1}}) fail("rails did not report converged");
  if (trim_settled != {RAILS{1'b1}}) fail("trim did not settle");
  if (start_codes.size() == 0 || !is_trim(start_codes[start_codes.size()-1]))
    fail("no trim group after common mode");
  for (int e = 0; e < EDGES; e++) begin
    if (live_of(e) > opt_point[e] + 8 || live_of(e) + 8 < opt_point[e])
      fail($sformatf("edge %0d converged at %0d, optimum %0d", e, live_of(e), opt_point[e]));
  end
endtask

// ---------------------------------------------------------------------------
// Convergence with two pairs per decision
// ---------------------------------------------------------------------------
task automatic test_converge_pairs();
  cfg.pairs = 2;
  test_converge();
  if (int'(decisions) >= group_codes.size() / 2)
    fail($sformatf("%0d decisions for %0d groups", decisions, group_codes.size()));
endtask

// ---------------------------------------------------------------------------
// Flagged windows hold A and block new groups
// ---------------------------------------------------------------------------
// A flag while B is live replaces B by A, and the flagged group is run again
// in its own order within the same decision.
task automatic test_freeze();
  script = '{1, 1, 1, 1, 1, 1};
  single_rail();
  enable_optimizer();
  wait_starts(1);
  wait_apply_b();
  @(posedge clk);
  req_flag = 1;
  wait_results(1);
  if (int'(decisions) != 0 || !group_flags[0]) fail("flagged group made a decision");
  wait_results(2);
  wait_periods(2);
  if (group_orders.size() < 3 || group_orders[1] != 0 || group_orders[2] != 1 || group_firsts[1])
    fail($sformatf("groups after a flag: orders %p firsts %p", group_orders, group_firsts));
  if (int'(decisions) != 1) fail($sformatf("%0d decisions after the rerun pair", decisions));

  // A flag while idle stops the next start until a clean window
  for (int i = 0; i < 4; i++) begin
    @(posedge clk);
    req_flag = 1;
    wait_periods(1);
  end
  wait_starts(2);
  wait_verdicts(1);
endtask

// ---------------------------------------------------------------------------
// Mirrored pairs, the first mark and the pair count
// ---------------------------------------------------------------------------
// PAIRS = 3. The first decision is inconclusive after three pairs, the second
// ends on a passing test after its first pair and the third after its second.
task automatic test_pairs();
  bit want_orders[$] = '{0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1};
  bit want_firsts[$] = '{1, 0, 0, 0, 0, 0, 1, 0, 1, 0, 0, 0};
  cfg.pairs = 3;
  script = '{0, 0, 0, 1, 0, 2};
  single_rail();
  enable_optimizer();
  wait_groups(12);
  wait_results(1);
  wait_periods(2);
  for (int i = 0; i < 12; i++) begin
    if (group_orders[i] != want_orders[i] || group_firsts[i] != want_firsts[i])
      fail($sformatf("group %0d order %0b first %0b, expected %0b %0b", i, group_orders[i],
                     group_firsts[i], want_orders[i], want_firsts[i]));
  end
  if (int'(decisions) != 3) fail($sformatf("%0d decisions, expected 3", decisions));

  // HL at 16 inconclusive doubles, LH accepts at 16, HL at 32 is A better
  if (start_steps[0] != 16 || start_steps[1] != 16 || start_steps[2] != 32)
    fail($sformatf("decision steps %0d %0d %0d", start_steps[0], start_steps[1], start_steps[2]));
  if (start_codes[0] != 1 || start_codes[1] != 0 || start_codes[2] != 1)
    fail($sformatf("decision groups %0d %0d %0d", start_codes[0], start_codes[1], start_codes[2]));
  if (live_of(0) != DT_MAX - 16 || live_of(1) != DT_MAX)
    fail($sformatf("edges after three decisions %0d %0d", live_of(0), live_of(1)));
endtask

// ---------------------------------------------------------------------------
// A flagged group is run again and the decision keeps its clean groups
// ---------------------------------------------------------------------------
task automatic test_rerun();
  bit want_orders[$] = '{0, 0, 1, 0, 1, 1, 0, 1, 0, 0, 1};
  bit want_firsts[$] = '{1, 0, 0, 1, 0, 0, 1, 0, 0, 0, 0};
  cfg.pairs   = 2;
  flag_groups = '{1, 0, 0, 0, 1, 0, 0, 0, 1, 0, 0};
  script      = '{1, 1, 0, 1};
  single_rail();
  enable_optimizer();
  wait_groups(11);
  wait_results(1);
  wait_periods(2);
  for (int i = 0; i < 11; i++) begin
    if (group_orders[i] != want_orders[i] || group_firsts[i] != want_firsts[i])
      fail($sformatf("group %0d order %0b first %0b, expected %0b %0b", i, group_orders[i],
                     group_firsts[i], want_orders[i], want_firsts[i]));
  end

  // Every pooled test sees both clean groups of each pair so far
  if (pool_at_verdict.size() < 4 || pool_at_verdict[0] != 2 || pool_at_verdict[1] != 2 ||
      pool_at_verdict[2] != 2 || pool_at_verdict[3] != 4)
    fail($sformatf("clean groups at each test %p, expected 2 2 2 4", pool_at_verdict));
  if (int'(decisions) != 3) fail($sformatf("%0d decisions, expected 3", decisions));
endtask

// ---------------------------------------------------------------------------
// Disable and band change abort the group and restore A
// ---------------------------------------------------------------------------
task automatic test_abort();
  script = '{1, 1, 1, 1, 1, 1, 1, 1};
  enable_optimizer();
  wait_starts(1);
  wait_apply_b();
  @(posedge clk);
  cfg.en = 0;
  wait_periods(3);
  if (aborts_seen != 1) fail("disable did not abort");
  enable_optimizer();
  wait_starts(1);
  wait_apply_b();
  set_band(0, 1);
  wait_periods(4);
  if (aborts_seen != 2) fail("band change did not abort");
  set_band(0, 0);
  wait_starts(2);
  wait_verdicts(1);
endtask

// ---------------------------------------------------------------------------
// Shoot-through during a group backs off the shortened edges only
// ---------------------------------------------------------------------------
// The flag comes from the first cycle of phase 1 latched with B live. Phase 1
// latches in the boundary cycle, so the cycle that starts after the B
// boundary still runs A.
task automatic test_shoot_group();
  script = '{1, 1};
  enable_optimizer();
  wait_starts(1);
  wait_apply_b();
  shoot_next_cycle(1);
  if (aborts_seen != 1) fail("shoot-through did not abort");
  if (floor_of(3) != DT_MAX - 16 + 8) fail($sformatf("HL floor of phase 1 at %0d", floor_of(3)));
  if (floor_of(2) != 0) fail("LH floor of phase 1 raised");
  wait_starts(1);
  wait_verdicts(1);
endtask

// ---------------------------------------------------------------------------
// Shoot-through with no group backs off both edges of the phase
// ---------------------------------------------------------------------------
task automatic test_shoot_idle();
  write_dt(2, 120, 90);
  wait_periods(1);
  shoot_next_cycle(2);
  if (live_of(4) != 128 || live_of(5) != 98) fail("idle back-off");
  if (floor_of(4) != 128 || floor_of(5) != 98) fail("idle floor raise");
  script = '{2, 2};
  enable_optimizer();
  wait_starts(1);
  wait_verdicts(1);
  shoot_at(3);
  wait_periods(2);
endtask

// ---------------------------------------------------------------------------
// Shoot-through with the floor at 205 faults the rail
// ---------------------------------------------------------------------------
task automatic test_shoot_ceiling();
  int p = (RAILS > 1) ? 5 : 0;
  write_floor(p, 205, 205);
  wait_periods(1);
  shoot_at(p);
  if (faults_seen != 1) fail("no rail fault at the ceiling");
  write_floor(p, 0, 205);
  wait_periods(1);
  script = '{1};
  enable_optimizer();
  wait_starts(1);
  wait_apply_b();
  shoot_at(p);
  wait_periods(4);
endtask

// ---------------------------------------------------------------------------
// A held phase ignores its flags until a cycle latched after the back-off
// ---------------------------------------------------------------------------
task automatic expect_phase(int p, int lh, int hl, string what);
  if (live_of(2 * p) != lh || live_of(2 * p + 1) != hl || floor_of(2 * p) != lh ||
      floor_of(2 * p + 1) != hl)
    fail($sformatf("phase %0d %s: live %0d/%0d floor %0d/%0d, expected %0d/%0d", p, what,
                   live_of(2 * p), live_of(2 * p + 1), floor_of(2 * p), floor_of(2 * p + 1), lh, hl));
endtask

task automatic expect_edge(int e, int live, int floor_value, string what);
  if (live_of(e) != live || floor_of(e) != floor_value)
    fail($sformatf("%s: live %0d floor %0d, expected %0d and %0d", what, live_of(e), floor_of(e), live,
                   floor_value));
endtask

task automatic test_shoot_hold();
  int aborts;

  // Phase 0 latched its next cycle before the boundary of the back-off
  write_dt(0, 120, 90);
  wait_periods(2);
  shoot_in_cycle(0, 10);
  shoot_in_cycle(0, 3);
  expect_phase(0, 128, 98, "after the first event");
  shoot_in_cycle(0, 21);
  shoot_in_cycle(0, 0);
  wait_periods(1);
  expect_phase(0, 128, 98, "after held events");
  shoot_in_cycle(0, 5);
  wait_periods(1);
  expect_phase(0, 136, 106, "after an event from a fresh cycle");

  // Phase 1 latches in the boundary cycle itself, which still sees old values
  write_dt(1, 60, 70);
  wait_periods(2);
  shoot_in_cycle(1, 10);
  shoot_in_cycle(1, 8);
  shoot_in_cycle(1, 3);
  wait_periods(1);
  expect_phase(1, 68, 78, "after events before the first fresh start");
  shoot_in_cycle(1, 7);
  wait_periods(1);
  expect_phase(1, 76, 86, "after an event past the fresh start");

  // Phase 4 latches and starts a fresh cycle within the period of the back-off
  write_dt(4, 100, 100);
  wait_periods(2);
  shoot_in_cycle(4, 2);
  wait_periods(1);
  shoot_in_cycle(4, 14);
  shoot_in_cycle(4, 20);
  wait_periods(1);
  expect_phase(4, 116, 116, "after an event past the fresh start");
  if (faults_seen != 0) fail("rail fault from a held phase");

  // During a group only the shortened edge backs off, once. The floors of
  // phase 0 are lowered first, or they would stop the group shortening it.
  write_floor(0, 0, 0);
  wait_periods(2);
  script = '{1, 1};
  enable_optimizer();
  wait_starts(1);
  wait_apply_b();
  aborts = aborts_seen;
  shoot_in_cycle(0, 10);
  shoot_in_cycle(0, 2);
  shoot_in_cycle(0, 22);
  wait_periods(1);
  if (aborts_seen != aborts + 1) fail($sformatf("%0d aborts for one back-off", aborts_seen - aborts));
  if (live_of(0) != 136 || floor_of(0) != 0) fail("LH edge of phase 0 moved on an HL back-off");
  // The abort restores A before the back-off, and the floor rises from B
  if (live_of(1) != 106 + 8 || floor_of(1) != 106 - 16 + 8)
    fail($sformatf("HL edge of phase 0 at %0d floor %0d after one back-off", live_of(1), floor_of(1)));
  wait_starts(1);
  wait_verdicts(1);
endtask

// ---------------------------------------------------------------------------
// Flags charged to the cycle that produced them
// ---------------------------------------------------------------------------
// The first group moves every HL edge of rail 0 from 100 to 84. Phase 2 flags
// from a B cycle and discards the group. Phase 1 flags in the same period from
// a cycle latched before B was applied. Phase 0 latched its first B cycle
// before the discard and flags one period late, with no group running.
task automatic test_shoot_late();
  int aborts;
  for (int p = 0; p < PHASES; p++) write_dt(p, 120, 100);
  wait_periods(2);
  script = '{1, 1};
  enable_optimizer();
  wait_starts(1);
  if (start_codes[0] != 1) fail($sformatf("first group %0d, expected the rail 0 HL group", start_codes[0]));
  do @(posedge clk); while (!(pe_apply_b && period));
  aborts = aborts_seen;

  shoot_in_cycle(1, 12);
  shoot_in_cycle(2, 14);
  shoot_in_cycle(0, 6);
  wait_periods(1);

  if (aborts_seen != aborts + 1) fail($sformatf("%0d aborts, expected one", aborts_seen - aborts));
  if (faults_seen != 0) fail("rail fault from a late flag");
  expect_edge(0, 120, 0, "LH of phase 0 after its late flag");
  expect_edge(1, 108, 92, "HL of phase 0 after its late flag");
  expect_edge(2, 128, 128, "LH of phase 1 after a flag from an A cycle");
  expect_edge(3, 108, 108, "HL of phase 1 after a flag from an A cycle");
  expect_edge(4, 120, 0, "LH of phase 2 after a flag from a B cycle");
  expect_edge(5, 108, 92, "HL of phase 2 after a flag from a B cycle");
  expect_edge(7, 100, 0, "HL of phase 3 restored to A");
  wait_starts(1);
  wait_verdicts(1);
endtask

// ---------------------------------------------------------------------------
// Flat loss across a step that straddles the minimum
// ---------------------------------------------------------------------------
// After the first accept every B lands on the flat, so each verdict is
// inconclusive. The group must halve and reverse each time and converge.
task automatic test_flat();
  int steps[4][$];
  int trim_after[2] = '{0, 0};

  flat_low          = 25;
  flat_high         = 130;
  cfg.step_start    = 64;
  cfg.step_max      = 64;
  cfg.conv_r        = 3;
  for (int p = 0; p < PHASES; p++) write_dt(p, 157, 157);
  wait_periods(2);
  enable_optimizer();
  wait_starts(8 * RAILS + RAILS);
  for (int e = 0; e < EDGES; e++) if (live_of(e) != 93) fail($sformatf("edge %0d at %0d", e, live_of(e)));

  // Common-mode steps: accept at 64 to 93, then B at 29, 125 and 77
  for (int i = 0; i < start_codes.size(); i++) begin
    if (is_trim(start_codes[i])) trim_after[(RAILS > 1 && start_codes[i] - 16 >= 8) ? 1 : 0]++;
    else steps[start_codes[i]].push_back(start_steps[i]);
  end
  for (int r = 0; r < RAILS; r++) begin
    for (int t = 0; t < 2; t++) begin
      int code = 2 * r + t;
      if (steps[code].size() != 4 || steps[code][0] != 64 || steps[code][1] != 64 ||
          steps[code][2] != 32 || steps[code][3] != 16)
        fail($sformatf("common-mode group %0d steps %p, expected 64 64 32 16", code, steps[code]));
    end
    if (trim_after[r] == 0) fail($sformatf("rail %0d did not move on to trim", r));
  end
  wait_verdicts(1);
endtask

// ---------------------------------------------------------------------------
// Loss flat over the whole range from the power-on setting
// ---------------------------------------------------------------------------
task automatic test_flat_max();
  int steps[4][$];
  int limit = 4000;

  flat_low       = 0;
  flat_high      = 205;
  cfg.step_start = 16;
  cfg.step_max   = 64;
  cfg.conv_r     = 3;
  enable_optimizer();
  while (limit > 0 && converged != {RAILS{1'b1}}) begin
    wait_periods(1);
    limit--;
  end
  if (converged != {RAILS{1'b1}}) fail("common mode did not converge on a flat loss");

  // Steps 16, 32 and 64, then a reversal at the largest step
  for (int i = 0; i < start_codes.size(); i++)
    if (!is_trim(start_codes[i])) steps[start_codes[i]].push_back(start_steps[i]);
  for (int code = 0; code < 2 * RAILS; code++) begin
    if (steps[code].size() < 4 || steps[code][0] != 16 || steps[code][1] != 32 ||
        steps[code][2] != 64 || steps[code][3] != 32)
      fail($sformatf("common-mode group %0d steps %p, expected 16 32 64 32 ...", code,
                     steps[code]));
  end
  for (int e = 0; e < EDGES; e++) if (live_of(e) != 205) fail($sformatf("edge %0d at %0d", e, live_of(e)));
endtask

// ---------------------------------------------------------------------------
// Learned optima are written on accepts and reloaded on band entry
// ---------------------------------------------------------------------------
task automatic test_learn();
  script = '{1, 1, 1, 1};
  for (int r = 0; r < 2; r++) begin
    cfg.table_lh[r][1] = 150;
    cfg.table_hl[r][1] = 140;
  end

  // Distinct floors per phase, so a common-mode move clamps every edge to a
  // different value and the readback must pick the right phase
  for (int p = 0; p < PHASES; p++) write_floor(p, 191 + 2 * p, 191 + 2 * p);
  wait_periods(2);
  enable_optimizer();
  wait_starts(4);
  wait_verdicts(1);
  @(posedge clk);
  cfg.en = 0;
  wait_periods(2);
  for (int p = 0; p < PHASES; p++) write_floor(p, 0, 0);
  wait_periods(2);
  for (int r = 0; r < RAILS; r++) set_band(r, 1);
  wait_periods(3);
  if (live_of(0) != 150 || live_of(1) != 140) fail("table not loaded in band 1");
  for (int r = 0; r < RAILS; r++) set_band(r, 0);
  wait_periods(3);
  if (!model.learned_ok[1][0] || live_of(1) != model.learned[1][0])
    fail($sformatf("learned HL not reloaded: %0d", live_of(1)));

  // Readback through the select port
  for (int band = 0; band < 4; band++) begin
    for (int p = 0; p < PHASES; p++) begin
      @(posedge clk);
      learn_sel = 5'({band[1:0], p[2:0]});
      @(posedge clk);
      @(negedge clk);
      for (int t = 0; t < 2; t++) begin
        int e = 2 * p + t;
        int value = (t != 0) ? int'(learn_data[15:8]) : int'(learn_data[7:0]);
        bit valid = learn_data[16+t];
        if (valid != model.learned_ok[e][band] || (valid && value != model.learned[e][band]))
          fail($sformatf("learned band %0d edge %0d: %0b/%0d, model %0b/%0d", band, e, valid, value,
                         model.learned_ok[e][band], model.learned[e][band]));
      end
    end
  end
endtask

// ---------------------------------------------------------------------------
// Two rails take turns, and a faulted rail gets none
// ---------------------------------------------------------------------------
task automatic test_rails();
  int first;
  enable_optimizer();
  wait_starts(6);
  if (RAILS > 1) begin
    for (int i = 1; i < start_codes.size(); i++) begin
      if (start_codes[i][1] == start_codes[i-1][1] && start_codes[i] < 16)
        fail("common-mode groups did not alternate between rails");
    end
    @(posedge clk);
    cfg.rail_state[1] = 3;
    wait_verdicts(1);
    first = start_codes.size();
    wait_starts(6);
    for (int i = first; i < start_codes.size(); i++) begin
      if (start_codes[i] < 16 && start_codes[i][1]) fail("faulted rail got a turn");
      if (start_codes[i] >= 16 && start_codes[i] - 16 >= 8) fail("faulted rail got a trim turn");
    end
    @(posedge clk);
    cfg.rail_state[1] = REGULATE;
    wait_starts(6);
  end
endtask

// ---------------------------------------------------------------------------
// Random traffic against the model
// ---------------------------------------------------------------------------
task automatic test_random();
  noise_pct   = 20;
  loss_margin = 40;
  cfg.conv_r  = $urandom_range(1, 4);
  cfg.step_start = $urandom_range(1, 32);
  cfg.step_max   = $urandom_range(16, 96);
  cfg.trim_max   = $urandom_range(0, 24);
  cfg.pairs      = $urandom_range(0, 3);
  for (int i = 0; i < 400; i++) flag_groups.push_back($urandom_range(0, 5) == 0);
  for (int i = 0; i < 200; i++) flag_pairs.push_back($urandom_range(0, 7) == 0);
  for (int e = 0; e < EDGES; e++) opt_point[e] = $urandom_range(20, 200);
  for (int r = 0; r < 2; r++)
    for (int k = 0; k < 4; k++) begin
      cfg.table_lh[r][k] = $urandom_range(0, 255);
      cfg.table_hl[r][k] = $urandom_range(0, 255);
    end
  enable_optimizer();
  for (int i = 0; i < 1500; i++) begin
    @(posedge clk);
    case ($urandom_range(0, 40))
      0: req_flag = 1;
      1: req_shoot[$urandom_range(0, 5)] = 1;
      2: if ($urandom_range(0, 3) == 0) cfg.en = !cfg.en;
      3: cfg.irail[$urandom_range(0, RAILS - 1)] = $urandom_range(0, 800);
      4: begin
        int p = $urandom_range(0, 5);
        cfg.dt_lh[p] = $urandom_range(0, 255);
        cfg.dt_hl[p] = $urandom_range(0, 255);
        req_dt_wr[p] = 1;
      end
      5: begin
        int p = $urandom_range(0, 5);
        cfg.floor_lh[p] = ($urandom_range(0, 3) == 0) ? $urandom_range(180, 255) : $urandom_range(0, 60);
        cfg.floor_hl[p] = $urandom_range(0, 60);
        req_floor_wr[p] = 1;
      end
      6: cfg.rail_state[$urandom_range(0, RAILS - 1)] = ($urandom_range(0, 2) == 0) ? 3 : REGULATE;
      7: cfg.phase_on = 6'($urandom_range(1, 63));
      8: cfg.backoff = $urandom_range(0, 40);
      9: cfg.pairs = $urandom_range(0, 3);
      10: cfg.pairs_max = $urandom_range(0, 5);
      11: cfg.reruns = $urandom_range(0, 4);
      default: ;
    endcase
    wait_periods($urandom_range(0, 6));
  end
  if (model.decisions == 0) fail("no decisions in random traffic");
endtask

// ---------------------------------------------------------------------------
// Every way a decision is dropped
// ---------------------------------------------------------------------------
task automatic expect_aborts(int count, string what);
  if (aborts_seen != count) fail($sformatf("%s: %0d aborts, expected %0d", what, aborts_seen, count));
endtask

task automatic test_drop();
  int last;
  cfg.pairs = 2;
  for (int i = 0; i < 60; i++) script.push_back(0);
  single_rail();

  // OPT_EN cleared with B live
  enable_optimizer();
  wait_starts(1);
  wait_apply_b();
  @(posedge clk);
  cfg.en = 0;
  wait_periods(2);
  expect_aborts(1, "OPT_EN cleared");

  // Band change
  enable_optimizer();
  wait_starts(1);
  wait_apply_b();
  set_band(0, 1);
  wait_periods(3);
  expect_aborts(2, "band change");

  // Shoot-through discard keeps the group state
  wait_starts(1);
  wait_apply_b();
  shoot_at(2);
  expect_aborts(3, "shoot-through");
  last = start_codes.size();
  wait_starts(1);
  if (start_codes[last] != start_codes[last-1] || start_steps[last] != start_steps[last-1])
    fail("shoot-through discard changed the group");

  // DT_CMD and FLOOR writes to a phase of the group
  wait_apply_b();
  write_dt(3, 150, 150);
  wait_periods(2);
  expect_aborts(4, "DT_CMD write");
  wait_starts(1);
  wait_apply_b();
  write_floor(0, 30, 30);
  wait_periods(2);
  expect_aborts(5, "FLOOR write");

  // Rail leaving REGULATE
  wait_starts(1);
  wait_apply_b();
  @(posedge clk);
  cfg.rail_state[0] = 3;
  wait_periods(2);
  expect_aborts(6, "rail fault");
  @(posedge clk);
  cfg.rail_state[0] = REGULATE;

  // Between two groups no group runs, so there is no abort
  wait_starts(1);
  wait_results(1);
  last = group_codes.size();
  shoot_at(1);
  expect_aborts(6, "shoot-through between groups");
  wait_groups(1);
  if (!group_firsts[last]) fail("group after a drop between groups is not marked first");

  // A write to a phase outside the group does not drop it
  @(posedge clk);
  cfg.phase_on = 6'h1F;
  wait_results(2);
  wait_starts(1);
  wait_apply_b();
  write_dt(5, 120, 120);
  wait_periods(2);
  expect_aborts(6, "write outside the group");
endtask

// ---------------------------------------------------------------------------
// Trim groups step up to TRIM_MAX_STEP
// ---------------------------------------------------------------------------
// Common mode accepts twice and doubles to 32, then converges on two A-better
// decisions. Every trim group then accepts three times at 6 ticks, the
// smaller of START_STEP and TRIM_MAX_STEP, and never doubles past it.
task automatic test_trim_step();
  int edges = (RAILS > 1) ? 8 : EDGES;
  int common_steps[$];
  cfg.trim_max = 6;
  cfg.conv_r   = 1;
  script = '{1, 1, 1, 1, 2, 2};
  for (int i = 0; i < 3 * edges; i++) script.push_back(1);
  single_rail();
  enable_optimizer();
  wait_starts(6 + 3 * edges);
  wait_verdicts(1);
  for (int i = 0; i < start_codes.size(); i++) begin
    if (!is_trim(start_codes[i])) common_steps.push_back(start_steps[i]);
    else if (start_steps[i] != 6) fail($sformatf("trim step %0d on group %0d", start_steps[i], start_codes[i]));
  end
  if (common_steps.size() != 6 || common_steps[4] != 32 || common_steps[5] != 32)
    fail($sformatf("common-mode steps %p, expected 16 16 16 16 32 32", common_steps));
  for (int e = 0; e < edges; e++)
    if (live_of(e) != DT_MAX - 32 - 18) fail($sformatf("trim edge %0d at %0d", e, live_of(e)));
endtask

// ---------------------------------------------------------------------------
// Floors at 205 clamp every group both ways, which counts as converged
// ---------------------------------------------------------------------------
task automatic test_pinned();
  int limit = 400;
  for (int p = 0; p < PHASES; p++) write_floor(p, 205, 205);
  wait_periods(2);
  enable_optimizer();
  while (limit > 0 && trim_settled != {RAILS{1'b1}}) begin
    wait_periods(1);
    limit--;
  end
  if (converged != {RAILS{1'b1}}) fail("rails with floors at 205 did not report converged");
  if (trim_settled != {RAILS{1'b1}}) fail("trim with floors at 205 did not settle");
  if (group_codes.size() != 0 || int'(decisions) != 0) fail("a group ran with every floor at 205");
endtask

// ---------------------------------------------------------------------------
// Shoot-through from a cycle that ran A, and from the other rail
// ---------------------------------------------------------------------------
// The first group moves the HL edges of rail 0. Phase 1 flags from a cycle
// of the A1 window and backs off both its edges. With two rails, phase 4 of
// rail 1 flags while B of the rail 0 group is live and backs off both edges.
task automatic test_shoot_other();
  for (int p = 0; p < PHASES; p++) write_dt(p, 120, 100);
  wait_periods(2);
  script = '{1, 1, 1, 1};
  enable_optimizer();
  wait_starts(1);
  shoot_next_cycle(1);
  expect_edge(2, 128, 128, "LH of phase 1 after a flag in A1");
  expect_edge(3, 108, 108, "HL of phase 1 after a flag in A1");
  if (aborts_seen != 1) fail("flag in A1 did not discard the group");
  if (RAILS > 1) begin
    // The discard keeps the group and the turn, so rail 0 HL runs again
    while (start_codes.size() < 2) @(posedge clk);
    if (start_codes[1] != 1) fail($sformatf("group %0d, expected the rail 0 HL group", start_codes[1]));
    wait_apply_b();
    shoot_next_cycle(4);
    expect_edge(8, 128, 128, "LH of phase 4 after a flag during a rail 0 group");
    expect_edge(9, 108, 108, "HL of phase 4 after a flag during a rail 0 group");
    if (aborts_seen != 2) fail("rail 1 flag did not discard the rail 0 group");
  end
  wait_starts(1);
  wait_verdicts(1);
endtask

// ---------------------------------------------------------------------------
// A B setting that flags its own group
// ---------------------------------------------------------------------------
// Every group of the rail 0 HL decision is flagged. Each such decision runs
// its first group and RERUNS reruns, then drops: the step halves with no
// reversal, nothing moves, DROPS counts it and LH takes the turn.
task automatic test_rerun_limit();
  int hl_steps[$];
  int hl_groups[$];
  int limit = 6000;
  int drops_seen;
  cfg.reruns = 4;
  flag_code  = 1;
  single_rail();
  enable_optimizer();
  while (limit > 0 && drops < 5) begin
    wait_periods(1);
    limit--;
    // B is live only inside a group
    for (int e = 1; e < EDGES; e += 2)
      if (!busy && live_of(e) != DT_MAX) fail($sformatf("HL edge %0d moved to %0d", e, live_of(e)));
  end
  drops_seen = int'(drops);
  if (drops_seen != 5) fail($sformatf("%0d drops", drops_seen));

  // Group counts and steps of the HL decisions
  for (int i = 0; i < group_codes.size(); i++) begin
    if (group_firsts[i]) begin
      if (group_codes[i] == 1) hl_groups.push_back(0);
      if (i > 0 && group_codes[i] == group_codes[i-1] && group_firsts[i])
        fail($sformatf("group %0d took two turns in a row", group_codes[i]));
    end
    if (group_codes[i] == 1) hl_groups[hl_groups.size()-1]++;
  end
  for (int i = 0; i < start_codes.size(); i++) if (start_codes[i] == 1) hl_steps.push_back(start_steps[i]);
  for (int i = 0; i < 5; i++) begin
    if (hl_groups[i] != 5) fail($sformatf("HL decision %0d ran %0d groups, expected 5", i, hl_groups[i]));
    if (hl_steps[i] != (16 >> i)) fail($sformatf("HL decision %0d at step %0d", i, hl_steps[i]));
  end
  if (|stalled) fail("stalled with verdicts between the drops");
  if (|converged) fail("converged with the HL group never deciding");
  // One decision may still be open
  if (start_codes.size() - int'(decisions) - drops_seen > 1 ||
      start_codes.size() - int'(decisions) - drops_seen < 0)
    fail($sformatf("%0d decisions and %0d drops for %0d decisions started", decisions, drops_seen,
                   start_codes.size()));
endtask

// ---------------------------------------------------------------------------
// A flagged pair is rerun whole, and counts as one rerun
// ---------------------------------------------------------------------------
// RERUNS = 3. The first decision (HL) has pairs flagged at its first, third
// and fourth completions and ends on the fifth. The second (LH) has four
// flagged pairs in a row and drops on the fourth.
task automatic test_pair_flag();
  int limit = 4000;
  cfg.pairs  = 2;
  cfg.reruns = 3;
  flag_pairs = '{1, 0, 1, 1, 0, 1, 1, 1, 1};
  script     = '{0, 1};
  single_rail();
  enable_optimizer();
  while (limit > 0 && (drops == 0 || start_codes.size() < 3)) begin
    wait_periods(1);
    limit--;
  end
  wait_periods(2);
  if (group_codes.size() < 19) fail($sformatf("only %0d groups", group_codes.size()));
  else begin
    for (int i = 0; i < 18; i++) begin
      if (group_orders[i] != i[0] || group_firsts[i] != (i == 0 || i == 10))
        fail($sformatf("group %0d order %0b first %0b", i, group_orders[i], group_firsts[i]));
      if (group_codes[i] != ((i < 10) ? 1 : 0))
        fail($sformatf("group %0d code %0d", i, group_codes[i]));
    end
    if (!group_firsts[18] || group_codes[18] != 1) fail("no new HL decision after the drop");
  end
  if (pool_at_verdict.size() < 2 || pool_at_verdict[0] != 2 || pool_at_verdict[1] != 4)
    fail($sformatf("clean groups at each test %p, expected 2 4", pool_at_verdict));
  if (live_of(1) != DT_MAX - 16) fail($sformatf("HL edge at %0d after the accept", live_of(1)));
  if (live_of(0) != DT_MAX) fail($sformatf("LH edge moved to %0d", live_of(0)));
  if (int'(drops) != 1 || int'(decisions) < 1) fail($sformatf("%0d drops, %0d decisions", drops, decisions));

  // The dropped LH group takes half its step at its next decision
  wait_starts(2);
  for (int i = 0, n = 0; i < start_codes.size(); i++) begin
    if (start_codes[i] != 0) continue;
    if (start_steps[i] != ((n == 0) ? 16 : 8)) fail($sformatf("LH decision %0d at step %0d", n, start_steps[i]));
    n++;
  end
endtask

// ---------------------------------------------------------------------------
// STALLED after CONV_R drops in a row, cleared by a verdict and by reset
// ---------------------------------------------------------------------------
task automatic test_stall();
  int limit;
  int at_rise[2] = '{-1, -1};
  cfg.conv_r = 3;
  cfg.reruns = 0;
  flag_all   = 1;
  enable_optimizer();
  limit = 4000 * PERIOD;
  while (limit > 0 && stalled != {RAILS{1'b1}}) begin
    @(negedge clk);
    for (int r = 0; r < RAILS; r++) if (stalled[r] && at_rise[r] < 0) at_rise[r] = int'(drops);
    limit--;
  end
  if (stalled != {RAILS{1'b1}}) fail($sformatf("stalled %b", stalled));
  // Rails alternate, so rail 0 sees its third drop as the fifth of two rails
  if (at_rise[0] != ((RAILS > 1) ? 5 : 3)) fail($sformatf("rail 0 stalled at drop %0d", at_rise[0]));
  if (RAILS > 1 && at_rise[1] != 6) fail($sformatf("rail 1 stalled at drop %0d", at_rise[1]));
  if (|converged) fail("converged on drops");
  if (decisions != 0) fail("decision taken with every group flagged");
  for (int e = 0; e < EDGES; e++) if (live_of(e) != DT_MAX) fail($sformatf("edge %0d moved", e));

  // A verdict clears the rail's bit
  flag_all = 0;
  limit = 4000;
  while (limit > 0 && int'(decisions) < RAILS) begin
    wait_periods(1);
    limit--;
  end
  wait_periods(1);
  if (|stalled) fail($sformatf("stalled %b after a verdict on every rail", stalled));

  // Stalled again, then cleared by disabling the optimizer
  flag_all = 1;
  limit = 6000;
  while (limit > 0 && stalled != {RAILS{1'b1}}) begin
    wait_periods(1);
    limit--;
  end
  if (stalled != {RAILS{1'b1}}) fail("did not stall a second time");
  @(posedge clk);
  cfg.en = 0;
  wait_periods(3);
  if (|stalled) fail("stalled survived a reset of the group state");
endtask

// ---------------------------------------------------------------------------
// Common mode at its largest step pools up to PAIRS_MAX pairs
// ---------------------------------------------------------------------------
// HL at 64 runs eight inconclusive pairs. LH at 64 then runs with PAIRS_MAX
// below PAIRS and stops at PAIRS, and HL at 32 stops at PAIRS.
task automatic test_long_pool();
  int sizes[$];
  int limit = 6000;
  cfg.step_start = 64;
  cfg.step_max   = 64;
  cfg.pairs      = 2;
  cfg.pairs_max  = 8;
  for (int i = 0; i < 12; i++) script.push_back(0);
  single_rail();
  enable_optimizer();
  while (limit > 0 && decisions < 1) begin
    wait_periods(1);
    limit--;
  end
  @(posedge clk);
  cfg.pairs_max = 1;
  while (limit > 0 && decisions < 3) begin
    wait_periods(1);
    limit--;
  end
  wait_periods(2);
  for (int i = 0; i < group_codes.size(); i++) begin
    if (group_firsts[i]) sizes.push_back(0);
    sizes[sizes.size()-1]++;
  end
  if (sizes.size() < 4 || sizes[0] != 16 || sizes[1] != 4 || sizes[2] != 4)
    fail($sformatf("groups per decision %p, expected 16 4 4", sizes));
  if (start_steps.size() < 3 || start_steps[0] != 64 || start_steps[1] != 64 || start_steps[2] != 32)
    fail($sformatf("decision steps %p", start_steps));
  for (int i = 0; i < 8; i++)
    if (pool_at_verdict[i] != 2 * (i + 1)) fail($sformatf("clean groups at test %0d: %0d", i, pool_at_verdict[i]));
endtask

// ---------------------------------------------------------------------------
// Trim stops at PAIRS even at its largest step
// ---------------------------------------------------------------------------
task automatic test_trim_pool();
  int sizes[$];
  int codes[$];
  int limit = 8000;
  cfg.conv_r     = 1;
  cfg.step_start = 16;
  cfg.trim_max   = 16;
  cfg.pairs      = 2;
  cfg.pairs_max  = 8;
  script = '{2, 2};
  for (int i = 0; i < 12; i++) script.push_back(0);
  single_rail();
  enable_optimizer();
  while (limit > 0 && decisions < 6) begin
    wait_periods(1);
    limit--;
  end
  wait_periods(2);
  for (int i = 0; i < group_codes.size(); i++) begin
    if (group_firsts[i]) begin
      sizes.push_back(0);
      codes.push_back(group_codes[i]);
    end
    sizes[sizes.size()-1]++;
  end
  if (sizes.size() < 6) fail($sformatf("only %0d decisions", sizes.size()));
  else begin
    if (codes[0] != 1 || codes[1] != 0 || sizes[0] != 2 || sizes[1] != 2)
      fail($sformatf("common-mode decisions %p of %p groups", codes, sizes));
    for (int i = 2; i < 6; i++) begin
      if (!is_trim(codes[i]) || start_steps[i] != 16 || sizes[i] != 4)
        fail($sformatf("decision %0d: group %0d step %0d, %0d groups", i, codes[i], start_steps[i], sizes[i]));
    end
  end
endtask

// ---------------------------------------------------------------------------
// Rail, type and summed B - A with each start
// ---------------------------------------------------------------------------
// Every dead time at 100 and the floors of phases 0 to 2 at 90, so a step of
// 16 towards shorter gives -10 on those edges and -16 on the others.
function automatic int rail_phase_delta(int r, int other);
  int sum = 0;
  for (int p = 0; p < PHASES; p++) begin
    if ((RAILS > 1 && p >= 4) != (r != 0)) continue;
    sum += (p < 3) ? -10 : other;
  end
  return sum;
endfunction

// Every verdict is A better, so each group reverses and halves its step
// after each decision. Common mode converges after one decision per group.
function automatic int trim_delta(int e, int count);
  int step = 16 >> (count - 1);
  int room = (e / 2 < 3) ? 10 : 100;
  if (count % 2 == 0) return step;
  return (step < room) ? -step : -room;
endfunction

task automatic test_side_band();
  int limit = 8000;
  int seen[32];
  int want_delta;
  int want_rail;
  int want_type;
  cfg.conv_r = 1;
  for (int i = 0; i < 40; i++) script.push_back(2);
  for (int p = 0; p < PHASES; p++) begin
    write_floor(p, (p < 3) ? 90 : 0, (p < 3) ? 90 : 0);
    write_dt(p, 100, 100);
    wait_periods(1);
  end
  wait_periods(1);
  enable_optimizer();
  while (limit > 0 && start_codes.size() < 30) begin
    wait_periods(1);
    limit--;
  end
  wait_periods(1);
  if (start_codes.size() < 30) fail($sformatf("only %0d decisions", start_codes.size()));
  for (int i = 0; i < 32; i++) seen[i] = 0;
  for (int i = 0; i < group_codes.size(); i++) begin
    int code = group_codes[i];
    if (group_firsts[i]) seen[code]++;
    if (!is_trim(code)) begin
      want_rail  = code / 2;
      want_type  = code % 2;
      want_delta = rail_phase_delta(want_rail, -16);
      if (seen[code] != 1) fail($sformatf("common-mode group %0d ran %0d decisions", code, seen[code]));
    end else begin
      int e = code - 16;
      want_rail  = (RAILS > 1 && e >= 8) ? 1 : 0;
      want_type  = e % 2;
      want_delta = trim_delta(e, seen[code]);
    end
    if (int'(group_rails[i]) != want_rail || int'(group_types[i]) != want_type || group_deltas[i] != want_delta)
      fail($sformatf("group %0d (code %0d): rail %0d type %0d delta %0d, expected %0d %0d %0d", i, code,
                     group_rails[i], group_types[i], group_deltas[i], want_rail, want_type, want_delta));
  end
endtask
