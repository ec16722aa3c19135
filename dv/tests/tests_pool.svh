// =============================================================================
// tests_pool.svh : pooled decisions, group flags, load contrast, back-off
// =============================================================================

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
localparam int  POOL_POLL_CNT   = 8;
localparam int  POOL_ORDER_BIT  = 5;
localparam int  POOL_LEAD_BIT   = 6;
localparam real POOL_AMPS       = 20.0;
localparam real POOL_DELTA_AMPS = 4.0;
localparam real POOL_TICK_S     = 3.125e-9 / 32.0;
localparam int  POOL_EDGE_SET   = 60;

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
function automatic bit pool_model_on();
  return opt_ref_on();
endfunction

// Every test here is compared with the optimizer reference model, so a run
// without it fails rather than pass on the design's word.
task automatic pool_require_model(string name);
  if (!pool_model_on()) tb_fail($sformatf("%s needs +OPT_REF", name));
endtask

function automatic int pool_slot();
  return dist_g + dist_w;
endfunction

// The first settle of a group starts at the boundary where PE_STATUS first
// reads busy and out of the lead-in. It is read once a period, a few cycles
// after the boundary, and a group result since the last reading marks a new
// group that began with no lead-in.
task automatic pool_wait_begin(int max_periods, string what, output int g0, output bit order);
  logic [31:0] data;
  int          strobes;
  bit          running;
  bit          running_q;
  longint      limit;
  limit     = cycle_count + longint'(max_periods) * BVR_PERIOD_CYCLES;
  strobes   = dist_verdicts_seen;
  running_q = 1'b1;
  forever begin
    @(negedge clk);
    while (int'(u_dut.bvr_dpwm_cnt) != POOL_POLL_CNT) @(negedge clk);
    if (cycle_count > limit) tb_fail($sformatf("%s: no group began in %0d periods", what, max_periods));
    apb_read(BVR_REG_PE_STATUS, data);
    running = data[BVR_PE_BUSY] && !data[POOL_LEAD_BIT];
    if (running && (!running_q || dist_verdicts_seen != strobes)) begin
      g0    = dist_period;
      order = data[POOL_ORDER_BIT];
      $display("[%0d] %s: group in order %0d began in period %0d", cycle_count, what, order, g0);
      return;
    end
    running_q = running;
    strobes   = dist_verdicts_seen;
  end
endtask

// Waits for the result of the group that began in period g0 and returns
// PE_STATUS read after it, once the model has taken the group.
task automatic pool_wait_result(int g0, string what, output logic [31:0] status);
  int groups;
  groups = u_dut.u_opt_ref.group_cnt;
  dist_wait_period(g0 + dist_group_periods());
  while (u_dut.u_opt_ref.group_cnt == groups) begin
    if (dist_period > g0 + dist_group_periods() + 2)
      tb_fail($sformatf("%s: no result for the group from period %0d", what, g0));
    @(posedge clk);
  end
  apb_read(BVR_REG_PE_STATUS, status);
endtask

task automatic pool_read_var(output logic [63:0] value);
  logic [31:0] low;
  logic [31:0] high;
  apb_read(BVR_REG_PE_VAR_LO, low);
  apb_read(BVR_REG_PE_VAR_HI, high);
  value = {high, low};
endtask

task automatic pool_finish(string name);
  opt_readback_on = 1'b0;
  opt_check_model(name);
endtask

task automatic pool_start_6p(string name, real amps);
  pool_require_model(name);
  opt_status_clear(cycle_count);
  dist_start(amps);
  dist_read_config();
  opt_readback();

  // The output and phase currents settle for a few hundred periods after
  // soft start, and that drift alone can reach the load-contrast limit.
  wait_periods(OPT_START_SETTLE);
endtask

// Rail A at 0.6 V and rail B at 1.0 V by default
task automatic pool_start_4p2(string name, int mv_a, int mv_b, real amps_a, real amps_b);
  pool_require_model(name);
  opt_status_clear(cycle_count);
  set_load(0, amps_a);
  set_load(1, amps_b);
  two_start(mv_a, mv_b);
  apb_write(BVR_REG_OPT_SETTLE, DIST_OPT_SETTLE);
  wait_periods(20);
  dist_read_config();
  opt_readback();
endtask

// -----------------------------------------------------------------------------
// Events in the settle periods of a group
// -----------------------------------------------------------------------------
// Each of the four settle periods gets one event in its own group: a phase
// shed or add, a DT_CMD write, or rail B disabled. The group must be flagged
// with V and OPT_DECISIONS left as they were. A write to a phase of the group
// would drop the decision, so the write goes to phase 5, shed beforehand.
localparam int POOL_EV_SHED   = 0;
localparam int POOL_EV_WRITE  = 1;
localparam int POOL_EV_RAIL_B = 2;

task automatic pool_settle_event(int kind, int k);
  logic [31:0] data;
  case (kind)
    POOL_EV_SHED: set_force_n(0, (k % 2 == 0) ? 5 : 0, 1'b0);
    POOL_EV_WRITE: apb_write(BVR_REG_DT_CMD + 12'd20, {16'd0, 8'(100 + k), 8'(100 + k)});
    default: begin
      apb_read(BVR_REG_CTRL, data);
      data[1] = 1'b0;
      apb_write(BVR_REG_CTRL, data);

      // The load model keeps drawing its current from a stopped rail, so
      // it is removed to leave the output charged, as a real load would.
      set_load(1, 0.0);
    end
  endcase
endtask

// Rail B's floors sit at 205, so every rail-B group is clamped both ways and
// every estimator group belongs to rail A.
task automatic pool_rail_b_clamped();
  for (int p = 4; p < 6; p++) apb_write(BVR_REG_FLOOR + 12'(4 * p), {16'd0, 8'd205, 8'd205});
  wait_periods(3);
endtask

task automatic pool_rail_b_restart(string name);
  logic [31:0] data;
  apb_read(BVR_REG_CTRL, data);
  data[1] = 1'b1;
  apb_write(BVR_REG_CTRL, data);
  two_wait_regulate(2'b10, 1000);
  set_load(1, 5.0);
  wait_periods(2 * DIST_OPT_SETTLE);
  check_no_fault(1, name);
endtask

task automatic run_opt_settle(string name, int kind);
  int          g0;
  bit          order;
  int          s;
  logic [31:0] status;
  logic [31:0] dec_before;
  logic [31:0] dec_after;
  logic [63:0] var_before;
  logic [63:0] var_after;
  int          flagged;

  if (kind == POOL_EV_RAIL_B) begin
    pool_start_4p2(name, 800, 800, POOL_AMPS, 5.0);
    pool_rail_b_clamped();
  end else begin
    pool_start_6p(name, 30.0);
  end
  if (kind == POOL_EV_WRITE) begin
    set_force_n(0, 5, 1'b0);
    wait_periods(4);
  end
  dist_opt_enable();
  s       = pool_slot();
  flagged = 0;

  for (int k = 0; k < 4; k++) begin
    pool_wait_begin(8 * dist_group_periods(), name, g0, order);
    pool_read_var(var_before);
    apb_read(BVR_REG_OPT_DECISIONS, dec_before);
    dist_wait_period(g0 + k * s + dist_g / 2);
    pool_settle_event(kind, k);
    $display("[%0d] %s: event in period %0d, settle of window %0d", cycle_count, name,
             dist_period - g0, k + 1);
    pool_wait_result(g0, name, status);
    pool_read_var(var_after);
    apb_read(BVR_REG_OPT_DECISIONS, dec_after);
    $display("RESULT %s: settle of window %0d, order %0d, PE_STATUS 0x%08h, V %0d to %0d, OPT_DECISIONS %0d to %0d, model flag %0d (%0d event)",
             name, k + 1, order, status, var_before, var_after, dec_before[15:0],
             dec_after[15:0], u_dut.u_opt_ref.ref_flagged, u_dut.u_opt_ref.event_state);
    tb_check(status[BVR_PE_GROUP_FLAG],
             $sformatf("%s: group with an event in the settle of window %0d not flagged", name, k + 1));
    tb_check(var_after == var_before,
             $sformatf("%s: V moves from %0d to %0d on a flagged group", name, var_before, var_after));
    tb_check(dec_after[15:0] == dec_before[15:0],
             $sformatf("%s: OPT_DECISIONS moves on a flagged group", name));
    tb_check(u_dut.u_opt_ref.event_state == 2,
             $sformatf("%s: model does not place the event in the group", name));
    if (status[BVR_PE_GROUP_FLAG]) flagged++;
    if (kind == POOL_EV_RAIL_B) pool_rail_b_restart(name);
  end

  $display("RESULT %s: %0d of 4 groups flagged", name, flagged);
  check_no_fault(0, name);
  pool_finish(name);
endtask

task automatic test_opt_settle_shed();
  run_opt_settle("opt_settle_shed", POOL_EV_SHED);
endtask

task automatic test_opt_settle_write();
  run_opt_settle("opt_settle_write", POOL_EV_WRITE);
endtask

task automatic test_opt_settle_rail_b();
  run_opt_settle("opt_settle_rail_b", POOL_EV_RAIL_B);
endtask

// -----------------------------------------------------------------------------
// Load flags
// -----------------------------------------------------------------------------
// A load that alternates every window slot steps by twice the load delta with
// no contrast between the B and A windows. A load that rises through the
// first half of a group and falls through the second stays under the load
// delta with a large contrast. A linear ramp gives neither.
localparam int POOL_LOAD_DELTA  = 0;
localparam int POOL_LOAD_TURN   = 1;
localparam int POOL_LOAD_LINEAR = 2;

task automatic pool_shape_load(int rail, int kind, int g0, real base, real amount);
  int s;
  s = pool_slot();
  case (kind)
    POOL_LOAD_DELTA: begin
      for (int k = 0; k < 4; k++) begin
        dist_wait_period(g0 + k * s);
        set_load(rail, (k % 2 == 0) ? base + amount : base);
      end
    end
    POOL_LOAD_TURN: begin
      load_ramp(rail, base + amount, real'(2 * s));
      dist_wait_period(g0 + 2 * s);
      load_ramp(rail, base, real'(2 * s));
    end
    default: load_ramp(rail, base + amount, real'(4 * s));
  endcase
endtask

task automatic run_opt_load(string name, int kind);
  localparam int GROUPS = 2;
  int          g0;
  bit          order;
  real         base;
  logic [31:0] status;
  bit          want_flag;

  pool_start_6p(name, POOL_AMPS);
  dist_opt_enable();
  base = POOL_AMPS;

  for (int i = 0; i < GROUPS; i++) begin
    pool_wait_begin(8 * dist_group_periods(), name, g0, order);
    fork
      pool_shape_load(0, kind, g0, base, (kind == POOL_LOAD_TURN) ? 2.0 : POOL_DELTA_AMPS);
    join_none
    pool_wait_result(g0, name, status);
    if (kind == POOL_LOAD_LINEAR) base += POOL_DELTA_AMPS;
    set_load(0, base);
    $display("RESULT %s: group %0d, order %0d, PE_STATUS 0x%08h, model events %0d, load delta %0d, contrast %0d (%0d)",
             name, i, order, status, u_dut.u_opt_ref.event_state, u_dut.u_opt_ref.delta_state,
             u_dut.u_opt_ref.contrast_state, u_dut.u_opt_ref.last_contrast);
    want_flag = kind != POOL_LOAD_LINEAR;
    tb_check(status[BVR_PE_GROUP_FLAG] == want_flag,
             $sformatf("%s: group %0d flag %0d, expected %0d", name, i, status[BVR_PE_GROUP_FLAG],
                       want_flag));
    tb_check(u_dut.u_opt_ref.event_state == 0,
             $sformatf("%s: group %0d carries another flag source", name, i));
    tb_check(u_dut.u_opt_ref.delta_state == ((kind == POOL_LOAD_DELTA) ? 2 : 0),
             $sformatf("%s: group %0d load delta state %0d", name, i, u_dut.u_opt_ref.delta_state));
    tb_check(u_dut.u_opt_ref.contrast_state == ((kind == POOL_LOAD_TURN) ? 2 : 0),
             $sformatf("%s: group %0d contrast state %0d", name, i, u_dut.u_opt_ref.contrast_state));
    wait_periods(2);
  end
  check_no_fault(0, name);
  pool_finish(name);
endtask

task automatic test_opt_load_delta();
  run_opt_load("opt_load_delta", POOL_LOAD_DELTA);
endtask

task automatic test_opt_load_turn();
  run_opt_load("opt_load_turn", POOL_LOAD_TURN);
endtask

task automatic test_opt_load_linear();
  run_opt_load("opt_load_linear", POOL_LOAD_LINEAR);
endtask

// Rail A at 0.6 V and rail B at 1.0 V each turn round inside the group with
// the same sign, each at 0.8 of the contrast limit on its own. A turn of
// amplitude a puts the B windows' mean current a / 2 above the A windows'.
// Phase-current noise is lowered so that neither rail alone reaches the
// limit by chance. Rail B's floors hold every decision on rail A.
task automatic test_opt_contrast_two();
  localparam real SHARE = 0.8;
  string       name = "opt_contrast_two";
  int          g0;
  bit          order;
  logic [31:0] status;
  logic [31:0] data;
  real         limit_w;
  real         amount_a;
  real         amount_b;

  pool_start_4p2(name, 600, 1000, POOL_AMPS, 8.0);
  pool_rail_b_clamped();
  apb_read(BVR_REG_PE_CONTRAST, data);
  limit_w  = 1.0e-4 * real'(data[15:0]);
  amount_a = 2.0 * SHARE * limit_w / 0.6;
  amount_b = 2.0 * SHARE * limit_w / 1.0;
  for (int p = 0; p < 6; p++) u_iph_adc.noise_lsb[p] = 0.3;
  $display("%s: contrast limit %.1f mW, turn of %.0f mA on rail A and %.0f mA on rail B", name,
           1.0e3 * limit_w, 1.0e3 * amount_a, 1.0e3 * amount_b);
  dist_opt_enable();

  pool_wait_begin(8 * dist_group_periods(), name, g0, order);
  fork
    pool_shape_load(0, POOL_LOAD_TURN, g0, POOL_AMPS, amount_a);
    pool_shape_load(1, POOL_LOAD_TURN, g0, 8.0, amount_b);
  join_none
  pool_wait_result(g0, name, status);
  $display("RESULT %s: order %0d, PE_STATUS 0x%08h, model contrast %0d (state %0d) against %0d, per rail %0d and %0d, load delta %0d",
           name, order, status, u_dut.u_opt_ref.last_contrast, u_dut.u_opt_ref.contrast_state,
           2 * dist_w * data[15:0], u_dut.u_opt_ref.rail_contrast[0],
           u_dut.u_opt_ref.rail_contrast[1], u_dut.u_opt_ref.delta_state);
  tb_check(status[BVR_PE_GROUP_FLAG], $sformatf("%s: group not flagged", name));
  tb_check(u_dut.u_opt_ref.contrast_state == 2, $sformatf("%s: model contrast not certain", name));
  tb_check(u_dut.u_opt_ref.delta_state == 0 && u_dut.u_opt_ref.event_state == 0,
           $sformatf("%s: another flag source", name));
  for (int r = 0; r < 2; r++)
    tb_check(u_dut.u_opt_ref.rail_contrast[r] < 2 * longint'(dist_w) * longint'(data[15:0]) &&
             -u_dut.u_opt_ref.rail_contrast[r] < 2 * longint'(dist_w) * longint'(data[15:0]),
             $sformatf("%s: rail %0d alone is over the limit", name, r));
  check_no_fault(0, name);
  check_no_fault(1, name);
  pool_finish(name);
endtask

// -----------------------------------------------------------------------------
// Shoot-through charged to its cycle
// -----------------------------------------------------------------------------
// The plant's threshold of one phase is raised just above its dead time for
// a few periods, so the flag comes from the plant's own edges.
task automatic pool_plant_shoot(int phase, int ticks, string what);
  real    saved;
  longint events;
  longint limit;
  saved  = u_plant.t_shoot[phase];
  events = u_plant.shoot_events[phase];
  u_plant.t_shoot[phase] = (real'(ticks) + 0.5) * POOL_TICK_S;
  limit = cycle_count + 4 * BVR_PERIOD_CYCLES;
  while (u_plant.shoot_events[phase] == events && cycle_count < limit) @(posedge clk);
  u_plant.t_shoot[phase] = saved;
  tb_check(u_plant.shoot_events[phase] != events,
           $sformatf("%s: the plant never flagged phase %0d", what, phase));
endtask

// A flag from the plant during A1 of an A-B-B-A group backs off both edges of
// the phase from A and drops the decision.
task automatic test_opt_shoot_a_window();
  localparam int PHASE = 2;
  string       name = "opt_shoot_a_window";
  int          lh[6];
  int          hl[6];
  int          floors[6];
  int          g0;
  bit          order;
  int          strobes;

  pool_start_6p(name, 30.0);
  for (int p = 0; p < 6; p++) begin
    lh[p]     = POOL_EDGE_SET;
    hl[p]     = POOL_EDGE_SET;
    floors[p] = 0;
  end
  dist_set_edges(lh, hl, floors, floors);
  dist_floor_moves_clear();
  dist_opt_enable(4, 64, 4);

  do pool_wait_begin(8 * dist_group_periods(), name, g0, order); while (order);
  dist_wait_period(g0 + dist_g + dist_w / 2);
  strobes = dist_verdicts_seen;
  lh[0]   = dist_live_of(PHASE, 1'b0);
  hl[0]   = dist_live_of(PHASE, 1'b1);
  pool_plant_shoot(PHASE, (lh[0] > hl[0]) ? lh[0] : hl[0], name);
  wait_periods(3);
  $display("RESULT %s: phase %0d from %0d/%0d to %0d/%0d, floors %0d/%0d", name, PHASE, lh[0],
           hl[0], dist_live_of(PHASE, 1'b0), dist_live_of(PHASE, 1'b1),
           dist_floor_of(PHASE, 1'b0), dist_floor_of(PHASE, 1'b1));
  tb_check(dist_floor_of(PHASE, 1'b0) == dist_sat205(lh[0] + dist_backoff) &&
           dist_floor_of(PHASE, 1'b1) == dist_sat205(hl[0] + dist_backoff),
           $sformatf("%s: both floors of phase %0d not raised from A", name, PHASE));
  dist_wait_period(g0 + dist_group_periods() + 2);
  tb_check(dist_verdicts_seen == strobes, $sformatf("%s: the group was not discarded", name));
  check_no_fault(0, name);
  pool_finish(name);
endtask

// 4+2: a flag from the plant on phase 4 during a B window of a rail-A group
task automatic test_opt_shoot_rail_b();
  localparam int PHASE = 4;
  string       name = "opt_shoot_rail_b";
  int          groups;
  int          g0;
  int          strobes;
  int          lh;
  int          hl;

  pool_start_4p2(name, 800, 800, POOL_AMPS, 5.0);
  for (int p = 0; p < 6; p++)
    apb_write(BVR_REG_DT_CMD + 12'(4 * p), {16'd0, 8'(POOL_EDGE_SET), 8'(POOL_EDGE_SET)});
  wait_periods(3);
  dist_floor_moves_clear();
  dist_watch_start();
  dist_opt_enable(4, 64, 4);

  groups = 0;
  forever begin
    dist_wait_b_apply(6 * dist_group_periods(), name);
    groups++;
    if ((dist_members & 12'hF00) == '0) break;
    if (groups == 12) tb_fail($sformatf("%s: no rail-A group in 12 groups", name));
  end
  dist_watch_on = 1'b0;
  g0 = dist_g0;
  dist_wait_period(dist_tb + dist_g + dist_w / 2);
  strobes = dist_verdicts_seen;
  lh      = dist_live_of(PHASE, 1'b0);
  hl      = dist_live_of(PHASE, 1'b1);
  pool_plant_shoot(PHASE, (lh > hl) ? lh : hl, name);
  wait_periods(3);
  $display("RESULT %s: rail-A group on edges %03h, phase %0d from %0d/%0d to %0d/%0d, floors %0d/%0d",
           name, dist_members, PHASE, lh, hl, dist_live_of(PHASE, 1'b0),
           dist_live_of(PHASE, 1'b1), dist_floor_of(PHASE, 1'b0), dist_floor_of(PHASE, 1'b1));
  tb_check(dist_floor_of(PHASE, 1'b0) == dist_sat205(lh + dist_backoff) &&
           dist_floor_of(PHASE, 1'b1) == dist_sat205(hl + dist_backoff),
           $sformatf("%s: both floors of phase %0d not raised", name, PHASE));
  for (int e = 0; e < 8; e++)
    if (dist_members[e])
      tb_check(dist_edge(u_dut.bvr_opt_dt_lh, u_dut.bvr_opt_dt_hl, e) == dist_edge(dist_a_lh, dist_a_hl, e),
               $sformatf("%s: rail-A edge %0d not back at A", name, e));
  dist_wait_period(g0 + dist_group_periods() + 2);
  tb_check(dist_verdicts_seen == strobes, $sformatf("%s: the group was not discarded", name));
  dist_watch_stop();
  check_no_fault(0, name);
  check_no_fault(1, name);
  pool_finish(name);
endtask

// -----------------------------------------------------------------------------
// Clamped groups, and DT_CMD written before OPT_EN
// -----------------------------------------------------------------------------
task automatic test_opt_floors_205();
  string       name = "opt_floors_205";
  logic [31:0] status;
  logic [31:0] data;
  int          strobes;

  pool_start_6p(name, POOL_AMPS);
  for (int p = 0; p < 6; p++) apb_write(BVR_REG_FLOOR + 12'(4 * p), {16'd0, 8'd205, 8'd205});
  wait_periods(3);
  // The floor writes flag the monitor window open at OPT_EN, and the
  // optimizer waits for a clean window before its first clamp skip.
  strobes = dist_verdicts_seen;
  dist_opt_enable();
  wait_periods(3 * dist_w + 2 * DIST_OPT_SETTLE);
  apb_read(BVR_REG_OPT_STATUS, status);
  apb_read(BVR_REG_OPT_DECISIONS, data);
  $display("RESULT %s: OPT_STATUS 0x%08h, OPT_DECISIONS %0d, %0d group results", name, status,
           data[15:0], dist_verdicts_seen - strobes);
  tb_check(status[BVR_OPT_CONVERGED_LSB], $sformatf("%s: rail not converged", name));
  tb_check(data[15:0] == 16'd0, $sformatf("%s: %0d decisions on clamped groups", name, data[15:0]));
  tb_check(dist_verdicts_seen == strobes, $sformatf("%s: an estimator group ran", name));
  for (int p = 0; p < 6; p++)
    tb_check(dist_live_of(p, 1'b0) == 205 && dist_live_of(p, 1'b1) == 205,
             $sformatf("%s: phase %0d left 205", name, p));
  check_no_fault(0, name);
  pool_finish(name);
endtask

// The written values are the starting A of the first decision
task automatic test_opt_dt_cmd_first();
  localparam int DECISIONS = 4;
  string       name = "opt_dt_cmd_first";
  logic [31:0] data;
  longint      limit;

  pool_start_6p(name, POOL_AMPS);
  for (int p = 0; p < 6; p++)
    apb_write(BVR_REG_DT_CMD + 12'(4 * p), {16'd0, 8'(140 - 4 * p), 8'(120 + 4 * p)});
  wait_periods(2);
  dist_opt_enable();
  limit = cycle_count + 64'd40 * dist_group_periods() * BVR_PERIOD_CYCLES;
  do begin
    wait_periods(64);
    apb_read(BVR_REG_OPT_DECISIONS, data);
  end while (int'(data[15:0]) < DECISIONS && cycle_count < limit);
  $display("RESULT %s: %0d decisions from DT_CMD written before OPT_EN", name, data[15:0]);
  tb_check(int'(data[15:0]) >= DECISIONS, $sformatf("%s: only %0d decisions", name, data[15:0]));
  check_no_fault(0, name);
  pool_finish(name);
endtask

// -----------------------------------------------------------------------------
// Shoot-through qualification and hold at their boundary cycles
// -----------------------------------------------------------------------------
// The port is raised at a chosen count and the event follows 4 cycles later.
// An event in the boundary cycle is applied at that boundary, one a cycle
// later at the next. In a hold, an event in the cycle of the start that ends
// it is ignored and one a cycle later acts. Every back-off moves the live LH
// value up by BACKOFF.
localparam int POOL_Q_PHASE = 3;

task automatic pool_raise_at(int count);
  @(negedge clk);
  while (int'(u_dut.bvr_dpwm_cnt) != count) @(negedge clk);
  inj_shoot[POOL_Q_PHASE] = 1'b1;
  repeat (3) @(negedge clk);
  inj_shoot[POOL_Q_PHASE] = 1'b0;
endtask

// Live LH value in the first cycle after the next boundary
task automatic pool_live_after_boundary(output int value);
  @(negedge clk);
  while (int'(u_dut.bvr_dpwm_cnt) != 1) @(negedge clk);
  value = dist_live_of(POOL_Q_PHASE, 1'b0);
endtask

task automatic pool_q_check(string name, string what, int value, int expected);
  $display("RESULT %s: %s, LH %0d (expected %0d), floor %0d", name, what, value, expected,
           dist_floor_of(POOL_Q_PHASE, 1'b0));
  tb_check(value == expected, $sformatf("%s: %s, LH %0d, expected %0d", name, what, value, expected));
endtask

task automatic test_opt_shoot_qualify();
  string       name = "opt_shoot_qualify";
  int          start_cnt;
  int          value;
  int          expected;
  logic [31:0] count_before;
  logic [31:0] count_after;

  pool_start_6p(name, 30.0);
  apb_write(BVR_REG_FLOOR + 12'(4 * POOL_Q_PHASE), {16'd0, 8'(POOL_EDGE_SET), 8'(POOL_EDGE_SET)});
  apb_write(BVR_REG_DT_CMD + 12'(4 * POOL_Q_PHASE), {16'd0, 8'(POOL_EDGE_SET), 8'(POOL_EDGE_SET)});
  wait_periods(3);
  apb_read(BVR_REG_SHOOT_CNT + 12'(4 * POOL_Q_PHASE), count_before);

  // Count of the phase's start
  @(negedge clk);
  while (!u_dut.bvr_dpwm_start[POOL_Q_PHASE]) @(negedge clk);
  start_cnt = int'(u_dut.bvr_dpwm_cnt);
  wait_periods(1);
  expected = POOL_EDGE_SET;

  // Event in the boundary cycle
  pool_raise_at(BVR_PERIOD_CYCLES - 4);
  pool_live_after_boundary(value);
  expected = dist_sat205(expected + dist_backoff);
  pool_q_check(name, "event in the boundary cycle, after that boundary", value, expected);
  wait_periods(1);

  // Event one cycle after a boundary
  pool_raise_at(BVR_PERIOD_CYCLES - 3);
  pool_live_after_boundary(value);
  pool_q_check(name, "event a cycle after the boundary, after that boundary", value, expected);
  pool_live_after_boundary(value);
  expected = dist_sat205(expected + dist_backoff);
  pool_q_check(name, "event a cycle after the boundary, after the next", value, expected);

  // Event in the cycle of the start that ends the hold
  pool_raise_at(start_cnt - 4);
  pool_live_after_boundary(value);
  pool_q_check(name, "event in the start that ends the hold", value, expected);
  wait_periods(1);

  // A new hold, then an event one cycle after the start that ends it
  pool_raise_at(start_cnt + 40);
  pool_live_after_boundary(value);
  expected = dist_sat205(expected + dist_backoff);
  pool_q_check(name, "event outside a hold", value, expected);
  pool_raise_at(start_cnt - 3);
  pool_live_after_boundary(value);
  expected = dist_sat205(expected + dist_backoff);
  pool_q_check(name, "event a cycle after the start that ends the hold", value, expected);

  apb_read(BVR_REG_SHOOT_CNT + 12'(4 * POOL_Q_PHASE), count_after);
  tb_check(count_after[15:0] == count_before[15:0] + 16'd5,
           $sformatf("%s: SHOOT_CNT moves by %0d for 5 events", name,
                     count_after[15:0] - count_before[15:0]));
  check_no_fault(0, name);
  pool_finish(name);
endtask

// -----------------------------------------------------------------------------
// Pair results at the observation points
// -----------------------------------------------------------------------------
// The start side band is kept from the accepted start, and the pair values
// are taken in the cycle after a result that completed or flagged a pair.
typedef struct {
  longint cycle;
  bit     flagged;
  bit     type_hl;
  int     delta;
  longint c_sum;
  longint o_value;
  int     coef;
  logic [1:0] verdict;
} pool_pair_t;

pool_pair_t pool_pairs[$];
bit         pool_side_type;
int         pool_side_delta;
bit         pool_result_q;
bit         pool_pair_q;
bit         pool_flag_q;
logic [1:0] pool_verdict_q;

function automatic int pool_coef(bit type_hl);
  return int'($signed(u_dut.bvr_pe_offs[16*type_hl+:16]));
endfunction

always @(posedge clk) begin
  pool_pair_t pair;
  if (rst_n !== 1'b1) begin
    pool_result_q = 1'b0;
  end else begin
    if (pool_result_q && (pool_pair_q || pool_flag_q)) begin
      pair.cycle   = cycle_count;
      pair.flagged = pool_flag_q;
      pair.type_hl = pool_side_type;
      pair.delta   = pool_side_delta;
      pair.c_sum   = longint'($signed(u_dut.bvr_pe_pair_c));
      pair.o_value = longint'($signed(u_dut.bvr_pe_pair_o));
      pair.coef    = pool_coef(pool_side_type);
      pair.verdict = pool_verdict_q;
      pool_pairs.push_back(pair);
    end
    if (u_dut.bvr_opt_group_start === 1'b1 && u_dut.bvr_pe_busy !== 1'b1) begin
      pool_side_type  = u_dut.bvr_opt_group_type;
      pool_side_delta = int'($signed(u_dut.bvr_opt_group_delta));
    end
    pool_result_q  = u_dut.bvr_pe_verdict_vld === 1'b1;
    pool_pair_q    = u_dut.bvr_pe_pair_done === 1'b1;
    pool_flag_q    = u_dut.bvr_pe_pair_flag === 1'b1;
    pool_verdict_q = u_dut.bvr_pe_verdict;
  end
end

// Pair limit in units of C for the live window
function automatic longint pool_pair_bound(int limit);
  return 2 * longint'(dist_w) * longint'(limit);
endfunction

task automatic pool_read_pair_cfg(output int limit, output int shift);
  logic [31:0] data;
  apb_read(BVR_REG_PE_PAIR, data);
  limit = int'(data[BVR_PE_PAIR_LIMIT_LSB+:16]);
  shift = int'(data[BVR_PE_OFFS_SHIFT_LSB+:4]);
endtask

function automatic string pool_pair_text(pool_pair_t pair, longint bound);
  return $sformatf("%s x %0d, C1 + C2 %0d, O %0d, E %0d (limit %0d), coefficient %0d, %s",
                   pair.type_hl ? "HL" : "LH", 2 * pair.delta, pair.c_sum, pair.o_value,
                   pair.c_sum - pair.o_value, bound, pair.coef,
                   pair.flagged ? "flagged" : $sformatf("clean, verdict %0d", pair.verdict));
endfunction

function automatic string pool_type_name(int type_hl);
  return (type_hl != 0) ? "HL" : "LH";
endfunction

// OPT_POOL with PAIRS kept and the other fields replaced
task automatic pool_write_pool(int pairs_max, int reruns);
  logic [31:0] data;
  apb_read(BVR_REG_OPT_POOL, data);
  data[BVR_OPT_PAIRS_MAX_LSB+:4] = 4'(pairs_max);
  data[BVR_OPT_RERUNS_LSB+:4]    = 4'(reruns);
  apb_write(BVR_REG_OPT_POOL, data);
endtask

task automatic pool_write_window(int win, int settle);
  logic [31:0] data;
  apb_read(BVR_REG_PE_CFG, data);
  data[BVR_PE_WIN_LSB+:5]    = 5'(win);
  data[BVR_PE_SETTLE_LSB+:8] = 8'(settle);
  apb_write(BVR_REG_PE_CFG, data);
  wait_periods(2);
  dist_read_config();
endtask

task automatic pool_write_k(int k);
  logic [31:0] data;
  apb_read(BVR_REG_PE_CFG, data);
  data[BVR_PE_K_LSB+:8] = 8'(k);
  apb_write(BVR_REG_PE_CFG, data);
endtask

// Plant loss of the live A and B of a group at a load, B less A (W)
function automatic real pool_b_less_a(logic [47:0] a_lh, logic [47:0] a_hl, logic [47:0] b_lh,
                                      logic [47:0] b_hl, real amps);
  real watts;
  watts = 0.0;
  for (int p = 0; p < 6; p++)
    watts += u_plant.phase_dt_power(p, int'(b_lh[p*8+:8]), int'(b_hl[p*8+:8]), amps / 6.0,
                                    u_plant.vin, 1.0e-3 * DIST_MV) -
             u_plant.phase_dt_power(p, int'(a_lh[p*8+:8]), int'(a_hl[p*8+:8]), amps / 6.0,
                                    u_plant.vin, 1.0e-3 * DIST_MV);
  return watts;
endfunction

// -----------------------------------------------------------------------------
// Load ripple against the pair test
// -----------------------------------------------------------------------------
// A +-0.1 A sine at 420 Hz on 20 A biases the two groups of a pair alike, so
// the group limit never sees it and the pair test must. Every accepted move
// must lower the plant's loss at the group's A and B, so none comes from the
// ripple.
localparam real POOL_RIPPLE_AMPS = 0.1;
localparam real POOL_RIPPLE_HZ   = 420.0;

bit pool_ripple_on;

task automatic pool_load_ripple(real base, real amplitude, real hz);
  while (pool_ripple_on) begin
    set_load(0, base + amplitude * $sin(6.283185307179586 * hz * real'(cycle_count) * 3.125e-9));
    wait_cycles(BVR_PERIOD_CYCLES);
  end
  set_load(0, base);
endtask

task automatic test_opt_load_ripple();
  string       name = "opt_load_ripple";
  int          groups;
  int          limit;
  int          shift;
  int          flagged;
  int          accepts;
  int          seen;
  real         watts;
  longint      bound;
  logic [31:0] data;

  if (!$value$plusargs("GROUPS=%d", groups)) groups = 8;
  pool_start_6p(name, POOL_AMPS);
  pool_read_pair_cfg(limit, shift);
  bound = pool_pair_bound(limit);
  dist_watch_start();
  pool_pairs.delete();
  pool_ripple_on = 1'b1;
  fork
    pool_load_ripple(POOL_AMPS, POOL_RIPPLE_AMPS, POOL_RIPPLE_HZ);
  join_none
  dist_opt_enable();

  // Accepts are judged by the plant at the group's A and B
  seen    = 0;
  accepts = 0;
  while (dist_verdict_count + dist_no_verdict < groups) begin
    dist_wait_groups(dist_verdict_count + dist_no_verdict + 1, 3 * dist_group_periods(), name);
    while (seen < pool_pairs.size()) begin
      $display("[%0d] %s: pair %0d, %s", cycle_count, name, seen,
               pool_pair_text(pool_pairs[seen], bound));
      tb_check(!pool_pairs[seen].flagged || pool_pairs[seen].verdict == 2'd0,
               $sformatf("%s: verdict %0d on a flagged pair", name, pool_pairs[seen].verdict));
      if (!pool_pairs[seen].flagged && pool_pairs[seen].verdict == 2'd1) begin
        watts = pool_b_less_a(dist_a_lh, dist_a_hl, dist_b_lh, dist_b_hl, POOL_AMPS);
        accepts++;
        $display("[%0d] %s: accept, B less A %.2f mW by the loss model", cycle_count, name,
                 1.0e3 * watts);
        tb_check(watts < 0.0, $sformatf("%s: accept of a B that costs %.2f mW", name, 1.0e3 * watts));
      end
      seen++;
    end
  end
  pool_ripple_on = 1'b0;
  dist_watch_stop();

  flagged = 0;
  foreach (pool_pairs[i]) if (pool_pairs[i].flagged) flagged++;
  apb_read(BVR_REG_OPT_DECISIONS, data);
  $display("RESULT %s: %0d pairs, %0d flagged by the pair test, %0d accepts, %0d decisions, %0d drops, pair limit %0d (0.1 mW)",
           name, pool_pairs.size(), flagged, accepts, data[15:0], data[31:16], limit);
  tb_check(flagged > 0, $sformatf("%s: no pair flagged by the ripple", name));
  dist_summary(name);
  check_no_fault(0, name);
  pool_finish(name);
endtask

// -----------------------------------------------------------------------------
// Steady load and 64-tick common-mode steps against the pair test
// -----------------------------------------------------------------------------
// Each edge type in turn runs common-mode decisions from 205 ticks at a
// 64-tick step, with the other type's floors at 205 so that its group is
// skipped. Between decisions OPT_EN is cleared and every dead time written
// back to 205, so every pair has the same A and B. K at its largest value
// lets a decision pool up to PAIRS_MAX pairs with PAIRS at 1, unless one pair
// already decides (a 64-tick HL step at 20 A does), and RERUNS at 15 runs a
// flagged pair again. An edge type has learned once |C1 + C2 - O| is under
// half the pair limit, and from that pair on the limit must never trip.
task automatic pool_pair_floors(bit type_hl);
  for (int p = 0; p < 6; p++)
    apb_write(BVR_REG_FLOOR + 12'(4 * p), type_hl ? {16'd0, 8'd0, 8'd205} : {16'd0, 8'd205, 8'd0});
endtask

task automatic pool_pair_decision(string name, bit type_hl, int pairs, int max_periods);
  logic [31:0] dec_start;
  logic [31:0] data;
  int          seen;
  int          mine;
  longint      limit;

  for (int p = 0; p < 6; p++) apb_write(BVR_REG_DT_CMD + 12'(4 * p), {16'd0, 8'd205, 8'd205});
  wait_periods(3);
  apb_read(BVR_REG_OPT_DECISIONS, dec_start);
  dist_opt_enable(64, 64, 4);
  limit = cycle_count + longint'(max_periods) * BVR_PERIOD_CYCLES;
  seen  = pool_pairs.size();
  mine  = 0;
  forever begin
    if (cycle_count > limit) tb_fail($sformatf("%s: no decision within %0d periods", name, max_periods));
    @(posedge clk);
    if (pool_pairs.size() == seen) continue;
    if (pool_pairs[seen].type_hl == type_hl && !pool_pairs[seen].flagged) mine++;
    seen++;
    wait_cycles(4);
    apb_read(BVR_REG_OPT_DECISIONS, data);
    if (data != dec_start || mine >= pairs) break;
  end
  apb_read(BVR_REG_OPT_CTRL, data);
  data[BVR_OPT_EN_LSB] = 1'b0;
  apb_write(BVR_REG_OPT_CTRL, data);
  wait_periods(4);
endtask

task automatic run_opt_pair_steady(string name, real amps);
  int          pairs;
  int          limit;
  int          shift;
  int          learned   [2];
  int          flagged   [2];
  int          late_flags[2];
  int          count     [2];
  int          clean     [2];
  int          reset_coef[2];
  longint      bound;
  logic [31:0] data;

  // The rail starts at 20 A, as the convergence tests do, and the load then
  // ramps to its value
  if (!$value$plusargs("PAIR_COUNT=%d", pairs)) pairs = 2;
  pool_require_model(name);
  opt_status_clear(cycle_count);
  dist_start(POOL_AMPS);
  load_ramp(0, amps, 20.0);
  dist_read_config();
  opt_readback();
  wait_periods(OPT_START_SETTLE);

  pool_read_pair_cfg(limit, shift);
  bound = pool_pair_bound(limit);
  for (int t = 0; t < 2; t++) reset_coef[t] = pool_coef(t[0]);
  pool_write_k(255);
  apb_read(BVR_REG_OPT_POOL, data);
  data[BVR_OPT_PAIRS_LSB+:4]     = 4'd1;
  data[BVR_OPT_PAIRS_MAX_LSB+:4] = 4'(pairs);
  data[BVR_OPT_RERUNS_LSB+:4]    = 4'd15;
  apb_write(BVR_REG_OPT_POOL, data);
  pool_pairs.delete();

  // HL first, then LH
  for (int t = 1; t >= 0; t--) begin
    pool_pair_floors(t[0]);
    clean[t] = 0;
    while (clean[t] < pairs) begin
      pool_pair_decision(name, t[0], pairs, 4 * (pairs + 16) * dist_group_periods());
      clean[t] = 0;
      foreach (pool_pairs[i]) if (int'(pool_pairs[i].type_hl) == t && !pool_pairs[i].flagged) clean[t]++;
    end
  end

  for (int t = 0; t < 2; t++) begin
    learned[t]    = -1;
    flagged[t]    = 0;
    late_flags[t] = 0;
    count[t]      = 0;
  end
  foreach (pool_pairs[i]) begin
    longint error;
    int     t;
    t     = int'(pool_pairs[i].type_hl);
    error = pool_pairs[i].c_sum - pool_pairs[i].o_value;
    $display("%s: pair %0d, %s", name, i, pool_pair_text(pool_pairs[i], bound));
    tb_check(pool_pairs[i].delta == -6 * 64,
             $sformatf("%s: pair %0d has delta %0d, not a 64-tick step", name, i, pool_pairs[i].delta));
    count[t]++;
    if (pool_pairs[i].flagged) flagged[t]++;
    if (learned[t] < 0 && 2 * (error < 0 ? -error : error) < bound) learned[t] = count[t] - 1;
    if (learned[t] >= 0 && pool_pairs[i].flagged) late_flags[t]++;
  end
  for (int t = 0; t < 2; t++) begin
    $display("RESULT %s: %s, %0d pairs at %.0f A, %0d flagged, learned after %0d pairs from the reset coefficient %0d, coefficient now %0d, pair limit %0d, OFFS_SHIFT %0d",
             name, pool_type_name(t), count[t], amps, flagged[t], learned[t], reset_coef[t],
             pool_coef(t[0]), limit, shift);
    tb_check(learned[t] >= 0, $sformatf("%s: %s offset not learned in %0d pairs", name,
                                        pool_type_name(t), count[t]));
    tb_check(late_flags[t] == 0, $sformatf("%s: %0d %s pairs flagged after the offset was learned",
                                           name, late_flags[t], pool_type_name(t)));
  end
  check_no_fault(0, name);
  pool_finish(name);
endtask

task automatic test_opt_pair_steady_20a();
  run_opt_pair_steady("opt_pair_steady_20a", 20.0);
endtask

task automatic test_opt_pair_steady_60a();
  run_opt_pair_steady("opt_pair_steady_60a", 60.0);
endtask

// -----------------------------------------------------------------------------
// Disturbance that flags every pair
// -----------------------------------------------------------------------------
// The load rises by 0.25 A whenever B is applied, so each group's contrast
// stays under the group limit and every pair is far over the pair limit. With
// one rerun and CONV_R = 2, the HL and the LH decision are each dropped at the
// rerun limit and the rail stalls. Once the load is steady, the next decision
// ends with a verdict and clears STALLED.
localparam real POOL_B_AMPS = 0.25;

bit pool_follow_on;

task automatic pool_load_follows_b(real base, real extra);
  while (pool_follow_on) begin
    @(posedge clk);
    if (u_dut.bvr_pe_apply_b === 1'b1) set_load(0, base + extra);
    if (u_dut.bvr_pe_apply_a === 1'b1) set_load(0, base);
  end
  set_load(0, base);
endtask

task automatic pool_read_stall(output bit stalled, output bit converged, output int drops,
                               output int decisions);
  logic [31:0] data;
  apb_read(BVR_REG_OPT_STATUS, data);
  stalled   = data[BVR_OPT_STALLED_LSB];
  converged = data[BVR_OPT_CONVERGED_LSB];
  apb_read(BVR_REG_OPT_DECISIONS, data);
  drops     = int'(data[BVR_OPT_DROPS_LSB+:16]);
  decisions = int'(data[15:0]);
endtask

task automatic test_opt_stalled();
  string       name = "opt_stalled";
  int          pair_limit;
  int          pair_shift;
  logic [47:0] start_lh;
  logic [47:0] start_hl;
  logic [31:0] data;
  bit          stalled;
  bit          converged;
  int          drops;
  int          decisions;
  int          clean;
  longint      limit;

  pool_start_6p(name, POOL_AMPS);
  pool_write_window(1, 8);
  pool_write_pool(8, 1);
  pool_read_pair_cfg(pair_limit, pair_shift);
  apb_write(BVR_REG_IRQ_STATUS, 32'hFFFF_FFFF);
  start_lh = u_dut.bvr_opt_dt_lh;
  start_hl = u_dut.bvr_opt_dt_hl;
  pool_pairs.delete();
  pool_follow_on = 1'b1;
  fork
    pool_load_follows_b(POOL_AMPS, POOL_B_AMPS);
  join_none
  dist_opt_enable(16, 64, 2);

  // Two drops at the rerun limit, four flagged pairs
  limit = cycle_count + longint'(12 * dist_group_periods()) * BVR_PERIOD_CYCLES;
  do begin
    wait_periods(16);
    pool_read_stall(stalled, converged, drops, decisions);
    if (cycle_count > limit) tb_fail($sformatf("%s: %0d drops and no stall", name, drops));
  end while (!stalled);
  apb_read(BVR_REG_IRQ_STATUS, data);
  $display("RESULT %s: STALLED after %0d drops, %0d pairs (%0d flagged), CONVERGED %0d, OPT_DECISIONS %0d, IRQ_STATUS 0x%02h",
           name, drops, pool_pairs.size(), pool_pairs.size() - pool_clean_pairs(), converged,
           decisions, data);
  tb_check(drops == 2, $sformatf("%s: STALLED with %0d drops, CONV_R is 2", name, drops));
  tb_check(!converged, $sformatf("%s: CONVERGED set by drops", name));
  tb_check(decisions == 0, $sformatf("%s: %0d decisions under the disturbance", name, decisions));
  tb_check(data[BVR_IRQ_STALLED], $sformatf("%s: IRQ_STATUS.STALLED not set", name));
  tb_check(pool_clean_pairs() == 0, $sformatf("%s: a pair passed the pair test", name));
  foreach (pool_pairs[i])
    $display("%s: pair %0d, %s", name, i, pool_pair_text(pool_pairs[i], pool_pair_bound(pair_limit)));

  // No dead time moved: every edge is at its start value at the next result
  @(posedge clk iff u_dut.bvr_pe_verdict_vld === 1'b1);
  tb_check(u_dut.bvr_opt_dt_lh == start_lh && u_dut.bvr_opt_dt_hl == start_hl,
           $sformatf("%s: dead times moved from %h/%h to %h/%h", name, start_lh, start_hl,
                     u_dut.bvr_opt_dt_lh, u_dut.bvr_opt_dt_hl));

  // Steady load and the reset rerun limit, then a decision with a verdict
  // clears STALLED
  pool_follow_on = 1'b0;
  pool_write_pool(8, int'(BVR_RST_OPT_RERUNS));
  limit = cycle_count + longint'(12 * dist_group_periods()) * BVR_PERIOD_CYCLES;
  do begin
    wait_periods(16);
    pool_read_stall(stalled, converged, drops, decisions);
    if (cycle_count > limit) tb_fail($sformatf("%s: STALLED not cleared on a steady load", name));
  end while (stalled);
  clean = pool_clean_pairs();
  $display("RESULT %s: STALLED cleared after %0d decisions, %0d drops, %0d clean pairs", name,
           decisions, drops, clean);
  tb_check(decisions > 0, $sformatf("%s: STALLED cleared with no decision", name));
  check_no_fault(0, name);
  pool_finish(name);
endtask

function automatic int pool_clean_pairs();
  int clean;
  clean = 0;
  foreach (pool_pairs[i]) if (!pool_pairs[i].flagged) clean++;
  return clean;
endfunction

// -----------------------------------------------------------------------------
// Set-point change in each settle period and each window
// -----------------------------------------------------------------------------
// VSET moves by 4 mV, alternately up and down, once in each of eight groups:
// in the settle of W1 to W4 and then in the middle of W1 to W4. Each group
// must be flagged with no verdict, V unchanged and OPT_DECISIONS unchanged.
localparam int POOL_VSET_STEP = 4;

task automatic test_opt_vset_flag();
  string       name = "opt_vset_flag";
  int          g0;
  bit          order;
  int          s;
  int          at;
  int          flagged;
  logic [31:0] status;
  logic [31:0] vset;
  logic [31:0] dec_before;
  logic [31:0] dec_after;
  logic [63:0] var_before;
  logic [63:0] var_after;
  string       where;

  pool_start_6p(name, POOL_AMPS);
  pool_write_window(0, 8);
  dist_opt_enable();
  s       = pool_slot();
  flagged = 0;
  apb_read(rail_reg(0, BVR_RREG_VSET), vset);

  for (int k = 0; k < 8; k++) begin
    pool_wait_begin(8 * dist_group_periods(), name, g0, order);
    pool_read_var(var_before);
    apb_read(BVR_REG_OPT_DECISIONS, dec_before);
    at    = (k < 4) ? g0 + k * s + 1 : g0 + (k - 4) * s + dist_g + dist_w / 2;
    where = (k < 4) ? $sformatf("settle of W%0d", k + 1) : $sformatf("W%0d", k - 3);
    dist_wait_period(at);
    vset[9:0] = (k % 2 == 0) ? vset[9:0] + 10'(POOL_VSET_STEP) : vset[9:0] - 10'(POOL_VSET_STEP);
    apb_write(rail_reg(0, BVR_RREG_VSET), vset);
    pool_wait_result(g0, name, status);
    pool_read_var(var_after);
    apb_read(BVR_REG_OPT_DECISIONS, dec_after);
    $display("RESULT %s: VSET to %0d mV in the %s (period %0d of the group), order %0d, PE_STATUS 0x%08h, V %0d to %0d, OPT_DECISIONS %0d to %0d",
             name, vset[9:0], where, at - g0, order, status, var_before, var_after,
             dec_before[15:0], dec_after[15:0]);
    tb_check(status[BVR_PE_GROUP_FLAG],
             $sformatf("%s: group with a set-point change in the %s not flagged", name, where));
    tb_check(status[1:0] == 2'd0, $sformatf("%s: verdict %0d with a set-point change in the %s",
                                            name, status[1:0], where));
    tb_check(var_after == var_before,
             $sformatf("%s: V moves from %0d to %0d on a flagged group", name, var_before, var_after));
    tb_check(dec_after[15:0] == dec_before[15:0],
             $sformatf("%s: OPT_DECISIONS moves on a flagged group", name));
    if (status[BVR_PE_GROUP_FLAG]) flagged++;
  end

  $display("RESULT %s: %0d of 8 groups flagged", name, flagged);
  check_no_fault(0, name);
  pool_finish(name);
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
`BVR_TEST(opt_settle_shed)
`BVR_TEST(opt_settle_write)
`BVR_TEST(opt_load_delta)
`BVR_TEST(opt_load_turn)
`BVR_TEST(opt_load_linear)
`BVR_TEST(opt_shoot_a_window)
`BVR_TEST(opt_floors_205)
`BVR_TEST(opt_dt_cmd_first)
`BVR_TEST(opt_shoot_qualify)
`BVR_TEST(opt_load_ripple)
`BVR_TEST(opt_pair_steady_20a)
`BVR_TEST(opt_pair_steady_60a)
`BVR_TEST(opt_stalled)
`BVR_TEST(opt_vset_flag)

if (RAILS == 2) begin : g_pool_4p2_tests
  `BVR_TEST(opt_settle_rail_b)
  `BVR_TEST(opt_contrast_two)
  `BVR_TEST(opt_shoot_rail_b)
end
