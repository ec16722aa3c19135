// =============================================================================
// tests_err_adv.svh : error requests across ERR_ADV changes
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
localparam int     SLOT_LATENCY      = 14;
localparam int     SLOT_FAST_LATENCY = 4;
localparam int     SLOT_MIN_GAP      = 24;
localparam int     SLOT_SETTLE       = 20;
localparam int     SLOT_AFTER        = 8;
localparam int     SLOT_WRITE_CNT    = 150;
localparam longint SLOT_PERIOD       = 64'(BVR_PERIOD_CYCLES);
localparam longint SLOT_IDLE_LIMIT   = 2 * SLOT_PERIOD;
localparam int     SLOT_CHANGES      = 60;
localparam int     SLOT_CHECK_EVERY  = 4;
localparam int     SLOT_MV[2]        = '{800, 1000};
localparam real    SLOT_AMPS_SIX     = 20.0;
localparam real    SLOT_AMPS_TWO[2]  = '{15.0, 8.0};

// Slot cycles, Interface Specification, section 2.3
localparam int SLOT_SIX[6]  = '{0, 53, 106, 160, 213, 266};
localparam int SLOT_FOUR[4] = '{0, 80, 160, 240};
localparam int SLOT_TWO[2]  = '{40, 200};

// Random values start at 28, where a 16-cycle conversion and the 7-cycle
// error path still reach the duty before the slot's phase latches 5 cycles
// ahead of its start. They span the shortest slot spacing less 24 cycles, so
// that a slot whose request one change moves behind the boundary can still
// be requested 24 cycles clear of its neighbours.
localparam int SLOT_ADV_LOW = 28;

// -----------------------------------------------------------------------------
// Slot grid
// -----------------------------------------------------------------------------
function automatic int slot_count(int rail);
  if (RAILS == 1) return 6;
  return (rail == 0) ? 4 : 2;
endfunction

function automatic int slot_cycle(int rail, int index);
  if (RAILS == 1) return SLOT_SIX[index];
  return (rail == 0) ? SLOT_FOUR[index] : SLOT_TWO[index];
endfunction

function automatic int slot_adv_high();
  return SLOT_ADV_LOW + ((RAILS == 1) ? SLOT_SIX[1] : SLOT_FOUR[1]) - SLOT_MIN_GAP;
endfunction

// -----------------------------------------------------------------------------
// Request and sample monitor
// -----------------------------------------------------------------------------
// Slot n of a rail is slot n mod N of period n / N, counted from the
// boundary at which monitoring began. A request serves the next slot that
// has none when it lies ERR_ADV cycles ahead of it, with ERR_ADV live or, in
// the period after a change, the value it replaced. A request in that period
// that lies on no slot is taken as a late request of the next slot.
bit     slot_on;
longint slot_base;
bit     slot_synced       [2];
longint slot_next         [2];
longint slot_request_at   [2][longint];
longint slot_sample_last  [2];
int     slot_min_gap      [2];
int     slot_requests     [2];
int     slot_doubles      [2];
int     slot_skips        [2];
int     slot_late         [2];
int     slot_off          [2];
int     slot_close        [2];
int     slot_adv_shadow;
int     slot_adv_live;
int     slot_adv_prev;
longint slot_adv_change;
int     slot_changes;
longint slot_hs_rise      [6];
logic [5:0] slot_hs_q;

initial slot_on = 1'b0;

function automatic longint slot_at(int rail, longint n);
  longint count;
  count = longint'(slot_count(rail));
  return slot_base + SLOT_PERIOD * (n / count) + longint'(slot_cycle(rail, int'(n % count)));
endfunction

// Slot starting in a cycle, or -1
function automatic longint slot_index(int rail, longint cycle);
  longint offset;
  longint period;
  int     cnt;
  offset = cycle - slot_base;
  if (offset < 0) return -1;
  period = offset / SLOT_PERIOD;
  cnt    = int'(offset % SLOT_PERIOD);
  for (int i = 0; i < slot_count(rail); i++)
    if (slot_cycle(rail, i) == cnt) return period * longint'(slot_count(rail)) + longint'(i);
  return -1;
endfunction

function automatic string slot_name(int rail, longint n);
  longint count;
  count = longint'(slot_count(rail));
  return $sformatf("slot %0d (cycle %0d) of period %0d", n % count,
                   slot_cycle(rail, int'(n % count)), n / count);
endfunction

function automatic string slot_when(longint cycle);
  longint offset;
  offset = cycle - slot_base;
  return $sformatf("count %0d of period %0d", offset % SLOT_PERIOD, offset / SLOT_PERIOD);
endfunction

function automatic void slot_take(int rail, longint n, longint cycle);
  slot_request_at[rail][n] = cycle;
  slot_next[rail]          = n + 1;
endfunction

function automatic void slot_request(int rail, longint cycle);
  int     advances[$];
  longint n;
  longint lead;
  longint top;
  bit     changing;
  string  first;

  slot_requests[rail]++;
  changing = slot_adv_change >= 0 && cycle < slot_adv_change + SLOT_PERIOD;
  advances.push_back(slot_adv_live);
  if (changing) advances.push_back(slot_adv_prev);
  top = longint'(slot_adv_live);
  if (changing && slot_adv_prev > slot_adv_live) top = longint'(slot_adv_prev);

  // First request after monitoring begins
  if (!slot_synced[rail]) begin
    n = slot_index(rail, cycle + longint'(slot_adv_live));
    tb_check(n >= 0, $sformatf("rail %0d: request at %s lies on no slot with ERR_ADV %0d", rail,
                               slot_when(cycle), slot_adv_live));
    if (n >= 0) begin
      slot_take(rail, n, cycle);
      slot_synced[rail] = 1'b1;
    end
    return;
  end

  // Next slot on schedule
  foreach (advances[i]) begin
    n = slot_index(rail, cycle + longint'(advances[i]));
    if (n == slot_next[rail]) begin
      slot_take(rail, n, cycle);
      return;
    end
  end

  // A slot already requested
  foreach (advances[i]) begin
    n = slot_index(rail, cycle + longint'(advances[i]));
    if (n >= 0 && n < slot_next[rail]) begin
      slot_doubles[rail]++;
      first = slot_request_at[rail].exists(n) ? slot_when(slot_request_at[rail][n]) :
                                                "before monitoring";
      tb_check(1'b0, $sformatf("rail %0d: %s requested twice, at %s and at %s (ERR_ADV %0d, was %0d)",
                               rail, slot_name(rail, n), first, slot_when(cycle), slot_adv_live,
                               slot_adv_prev));
      return;
    end
  end

  // A later slot, so the ones in between got none
  foreach (advances[i]) begin
    n = slot_index(rail, cycle + longint'(advances[i]));
    if (n > slot_next[rail]) begin
      slot_skips[rail] += int'(n - slot_next[rail]);
      tb_check(1'b0, $sformatf("rail %0d: %s got no request, the request at %s serves %s (ERR_ADV %0d, was %0d)",
                               rail, slot_name(rail, slot_next[rail]), slot_when(cycle),
                               slot_name(rail, n), slot_adv_live, slot_adv_prev));
      slot_take(rail, n, cycle);
      return;
    end
  end

  // Late request of a slot whose time moved behind the boundary
  lead = slot_at(rail, slot_next[rail]) - cycle;
  if (changing && lead >= 0 && lead <= top) begin
    slot_late[rail]++;
    slot_take(rail, slot_next[rail], cycle);
    return;
  end
  if (lead > top) begin
    slot_doubles[rail]++;
    tb_check(1'b0, $sformatf("rail %0d: extra request at %s, %0d cycles ahead of %s, the next slot without one",
                             rail, slot_when(cycle), lead, slot_name(rail, slot_next[rail])));
    return;
  end
  slot_off[rail]++;
  tb_check(1'b0, $sformatf("rail %0d: request at %s lies on no slot and %s passed without one (ERR_ADV %0d)",
                           rail, slot_when(cycle), slot_name(rail, slot_next[rail]), slot_adv_live));
  slot_synced[rail] = 1'b0;
endfunction

// A slot whose start passes with no request is counted as skipped
function automatic void slot_missed(int rail, longint cycle);
  if (!slot_synced[rail] || cycle < slot_at(rail, slot_next[rail])) return;
  slot_skips[rail]++;
  tb_check(1'b0, $sformatf("rail %0d: %s started at %s without a request (ERR_ADV %0d, was %0d)",
                           rail, slot_name(rail, slot_next[rail]), slot_when(cycle), slot_adv_live,
                           slot_adv_prev));
  slot_next[rail]++;
endfunction

function automatic void slot_sample(int rail, longint cycle);
  longint gap;
  if (slot_sample_last[rail] >= 0) begin
    gap = cycle - slot_sample_last[rail];
    if (gap < longint'(slot_min_gap[rail])) slot_min_gap[rail] = int'(gap);
    if (gap < longint'(SLOT_MIN_GAP)) begin
      slot_close[rail]++;
      tb_check(1'b0, $sformatf("rail %0d: error samples %0d cycles apart, the second at %s", rail,
                               gap, slot_when(cycle)));
    end
  end
  slot_sample_last[rail] = cycle;
endfunction

// The live ERR_ADV follows PWM_CFG writes at the boundary after the one in
// which they complete.
always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    slot_adv_shadow = int'(BVR_RST_ERR_ADV);
    slot_adv_live   = int'(BVR_RST_ERR_ADV);
    slot_adv_prev   = int'(BVR_RST_ERR_ADV);
    slot_adv_change = -1;
  end else begin
    if (u_dut.bvr_dpwm_period === 1'b1) begin
      if (slot_on)
        tb_check((cycle_count - slot_base) % SLOT_PERIOD == 0,
                 $sformatf("boundary at %s", slot_when(cycle_count)));
      if (slot_adv_shadow != slot_adv_live) begin
        slot_adv_prev   = slot_adv_live;
        slot_adv_live   = slot_adv_shadow;
        slot_adv_change = cycle_count;
        slot_changes++;
      end
    end
    if (bvr_psel_i && bvr_penable_i && bvr_pready_o && bvr_pwrite_i && !bvr_pslverr_o &&
        bvr_paddr_i == BVR_REG_PWM_CFG && bvr_pstrb_i[1])
      slot_adv_shadow = int'(bvr_pwdata_i[BVR_PWM_ERR_ADV_LSB+:8]);
    if (slot_on) begin
      for (int r = 0; r < RAILS; r++) begin
        if (bvr_err_req_o[r]) slot_request(r, cycle_count);
        if (bvr_err_vld_i[r]) slot_sample(r, cycle_count);
        slot_missed(r, cycle_count);
      end
      for (int p = 0; p < 6; p++) if (bvr_gate_hs_o[p] && !slot_hs_q[p]) slot_hs_rise[p] = cycle_count;
    end
  end
  slot_hs_q = bvr_gate_hs_o;
end

// -----------------------------------------------------------------------------
// Steps
// -----------------------------------------------------------------------------
logic [31:0] slot_pwm_cfg;

task automatic slot_rails_start(int latency, int first_adv);
  reset_dut(8);
  wait_cycles(8);
  for (int r = 0; r < RAILS; r++) u_err_adc.latency[r] = latency;
  apb_read(BVR_REG_PWM_CFG, slot_pwm_cfg);
  slot_pwm_cfg[BVR_PWM_ERR_ADV_LSB+:8] = 8'(first_adv);
  apb_write(BVR_REG_PWM_CFG, slot_pwm_cfg);
  wait_periods(2);
  if (RAILS == 2) begin
    for (int r = 0; r < 2; r++) begin
      set_load(r, SLOT_AMPS_TWO[r]);
      two_enable(r, SLOT_MV[r]);
    end
    two_wait_regulate(2'b11, SLOT_MV[1]);
  end else begin
    set_load(0, SLOT_AMPS_SIX);
    start_rail(0, SLOT_MV[0]);
  end
  wait_periods(SLOT_SETTLE);
  tb_check(slot_adv_live == first_adv,
           $sformatf("ERR_ADV %0d live before monitoring, expected %0d", slot_adv_live, first_adv));

  // Monitoring from a boundary
  @(negedge clk);
  while (u_dut.bvr_dpwm_period !== 1'b1) @(negedge clk);
  slot_base = cycle_count;
  for (int r = 0; r < 2; r++) begin
    slot_synced[r]      = 1'b0;
    slot_next[r]        = 0;
    slot_sample_last[r] = -1;
    slot_min_gap[r]     = 1 << 30;
    slot_requests[r]    = 0;
    slot_doubles[r]     = 0;
    slot_skips[r]       = 0;
    slot_late[r]        = 0;
    slot_off[r]         = 0;
    slot_close[r]       = 0;
    slot_request_at[r].delete();
  end
  for (int p = 0; p < 6; p++) slot_hs_rise[p] = cycle_count;
  slot_changes = 0;
  slot_on      = 1'b1;
endtask

task automatic slot_write(int value);
  slot_pwm_cfg[BVR_PWM_ERR_ADV_LSB+:8] = 8'(value);
  apb_write(BVR_REG_PWM_CFG, slot_pwm_cfg);
endtask

// Faults, rail states and gates
task automatic slot_check(string where);
  logic [31:0] data;
  for (int r = 0; r < RAILS; r++) begin
    apb_read((r != 0) ? BVR_REG_FAULT1 : BVR_REG_FAULT0, data);
    tb_check(data == 32'd0, $sformatf("%s: FAULT%0d reads 0x%02h", where, r, data));
  end
  apb_read(BVR_REG_STATUS, data);
  for (int r = 0; r < RAILS; r++)
    tb_check(data[BVR_STATUS_STATE_LSB+BVR_STATUS_STATE_STEP*r+:2] == BVR_RAIL_REGULATE,
             $sformatf("%s: STATUS 0x%08h shows rail %0d in state %0d", where, data, r,
                       data[BVR_STATUS_STATE_LSB+BVR_STATUS_STATE_STEP*r+:2]));
  for (int p = 0; p < 6; p++)
    tb_check(cycle_count - slot_hs_rise[p] <= SLOT_IDLE_LIMIT,
             $sformatf("%s: phase %0d high side idle for %0d cycles", where, p,
                       cycle_count - slot_hs_rise[p]));
endtask

// One write in mid-period, checked once it has been live a few periods
task automatic slot_step(int value, string name);
  longint live_at;
  longint issued;
  @(negedge clk);
  while (int'(u_dut.bvr_dpwm_cnt) != SLOT_WRITE_CNT) @(negedge clk);
  live_at = slot_adv_change;
  issued  = cycle_count;
  slot_write(value);
  while (slot_adv_change == live_at) begin
    @(negedge clk);
    if (cycle_count > issued + 2 * SLOT_PERIOD)
      tb_fail($sformatf("%s: ERR_ADV %0d never went live", name, value));
  end
  $display("[%0d] %s: ERR_ADV %0d to %0d live at period %0d", cycle_count, name, slot_adv_prev,
           slot_adv_live, (slot_adv_change - slot_base) / SLOT_PERIOD);
  wait_periods(SLOT_AFTER);
  slot_check($sformatf("%s, ERR_ADV %0d to %0d", name, slot_adv_prev, slot_adv_live));
endtask

task automatic slot_finish(string name, int changes);
  slot_on = 1'b0;
  for (int r = 0; r < RAILS; r++) begin
    $display("RESULT %s: rail %0d, %0d requests, %0d doubled, %0d skipped, %0d late, %0d off the grid, %0d samples under %0d cycles apart, closest %0d",
             name, r, slot_requests[r], slot_doubles[r], slot_skips[r], slot_late[r],
             slot_off[r], slot_close[r], SLOT_MIN_GAP, slot_min_gap[r]);
    tb_check(slot_requests[r] > 0, $sformatf("%s: no request of rail %0d seen", name, r));
  end
  $display("RESULT %s: %0d ERR_ADV changes live", name, slot_changes);
  tb_check(slot_changes >= changes,
           $sformatf("%s: %0d ERR_ADV changes live, expected at least %0d", name, slot_changes,
                     changes));
endtask

// -----------------------------------------------------------------------------
// Directed changes
// -----------------------------------------------------------------------------
// The first value is live from the start, and each later one is written in
// turn. Raising the advance comes first where a lowering faults the rail.
task automatic run_err_adv_steps(string name, int latency, int values[$]);
  slot_rails_start(latency, values[0]);
  for (int i = 1; i < values.size(); i++) slot_step(values[i], name);
  slot_finish(name, values.size() - 1);
endtask

// Slot 1 (cycle 53) moves its request across the boundary from 49 to 61 and
// back, then onto count 1, the first cycle with the new value live, from 49
// to 52 and off it from 52 to 44.
task automatic test_err_adv_steps();
  run_err_adv_steps("err_adv_steps", SLOT_LATENCY, '{49, 61, 49, 52, 44});
endtask

task automatic test_err_adv_steps_fast();
  run_err_adv_steps("err_adv_steps_fast", SLOT_FAST_LATENCY, '{61, 49, 52, 44});
endtask

// Rail B slot 40 crosses the boundary from 36 to 48, back, and from 36 to
// 76, and rail A slot 80 from 76 to 84 and back. Rail A then moves slot 80
// onto count 1 and off it (79, 70), and rail B slot 40 likewise (39, 30).
task automatic test_err_adv_steps_two();
  run_err_adv_steps("err_adv_steps_two", SLOT_LATENCY,
                    '{36, 48, 36, 76, 84, 76, 79, 70, 39, 30});
endtask

// Rail B slot 40 is requested twice from 48 to 36, and rail A slot 80 from
// 84 to 76.
task automatic test_err_adv_steps_two_fast();
  run_err_adv_steps("err_adv_steps_two_fast", SLOT_FAST_LATENCY, '{48, 36, 84, 76});
endtask

// -----------------------------------------------------------------------------
// Random changes
// -----------------------------------------------------------------------------
// Writes complete at random counts, boundary cycles and two writes in one
// period included.
task automatic run_err_adv_random(string name);
  int value;
  slot_rails_start(SLOT_LATENCY, int'(BVR_RST_ERR_ADV));
  for (int i = 0; i < SLOT_CHANGES; i++) begin
    wait_cycles($urandom_range(1, 3 * BVR_PERIOD_CYCLES));
    value = $urandom_range(SLOT_ADV_LOW, slot_adv_high());
    slot_write(value);
    if (i % SLOT_CHECK_EVERY == SLOT_CHECK_EVERY - 1)
      slot_check($sformatf("%s, after write %0d", name, i + 1));
  end
  wait_periods(SLOT_AFTER);
  slot_check($sformatf("%s, at the end", name));
  slot_finish(name, SLOT_CHANGES / 4);
endtask

task automatic test_err_adv_random();
  run_err_adv_random("err_adv_random");
endtask

task automatic test_err_adv_random_two();
  run_err_adv_random("err_adv_random_two");
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
if (RAILS == 1) begin : g_err_adv_6p_tests
  `BVR_TEST(err_adv_steps)
  `BVR_TEST(err_adv_steps_fast)
  `BVR_TEST(err_adv_random)
end

if (RAILS == 2) begin : g_err_adv_4p2_tests
  `BVR_TEST(err_adv_steps_two)
  `BVR_TEST(err_adv_steps_two_fast)
  `BVR_TEST(err_adv_random_two)
end
