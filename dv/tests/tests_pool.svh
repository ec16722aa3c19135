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
  dist_start(amps);
  dist_read_config();
  opt_readback();
endtask

// Rail A at 0.6 V and rail B at 1.0 V by default
task automatic pool_start_4p2(string name, int mv_a, int mv_b, real amps_a, real amps_b);
  pool_require_model(name);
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
// shed or add, a DT_CMD write of the group's A values, or rail B disabled.
// The group must be flagged with V and OPT_DECISIONS left as they were.
localparam int POOL_EV_SHED   = 0;
localparam int POOL_EV_WRITE  = 1;
localparam int POOL_EV_RAIL_B = 2;

task automatic pool_settle_event(int kind, int k);
  logic [31:0] data;
  int          a_lh;
  int          a_hl;
  case (kind)
    POOL_EV_SHED: set_force_n(0, (k % 2 == 0) ? 5 : 0, 1'b0);
    POOL_EV_WRITE: begin
      a_lh = u_dut.u_opt_ref.set_a[2];
      a_hl = u_dut.u_opt_ref.set_a[3];
      apb_write(BVR_REG_DT_CMD + 12'd4, {16'd0, 8'(a_hl), 8'(a_lh)});
    end
    default: begin
      apb_read(BVR_REG_CTRL, data);
      data[1] = 1'b0;
      apb_write(BVR_REG_CTRL, data);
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
// the same sign, each at 0.7 of the contrast limit on its own. Rail B's
// floors hold every decision on rail A.
task automatic test_opt_contrast_two();
  localparam real SHARE = 0.7;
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
  amount_a = SHARE * limit_w / 0.6;
  amount_b = SHARE * limit_w / 1.0;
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
  strobes = dist_verdicts_seen;
  dist_opt_enable();
  wait_periods(2 * DIST_OPT_SETTLE + 64);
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

if (RAILS == 2) begin : g_pool_4p2_tests
  `BVR_TEST(opt_settle_rail_b)
  `BVR_TEST(opt_contrast_two)
  `BVR_TEST(opt_shoot_rail_b)
end
