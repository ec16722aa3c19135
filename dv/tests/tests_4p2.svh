// =============================================================================
// tests_4p2.svh : closed-loop tests of the 4+2 two-rail build
// =============================================================================

// -----------------------------------------------------------------------------
// Rail layout and limits
// -----------------------------------------------------------------------------
localparam int     TWO_RAIL_B_SHIFT   = 1280;
localparam int     TWO_ADC_LATENCY    = 16;
localparam int     TWO_DUTY_LATENCY   = 7;
localparam int     TWO_OPT_SETTLE     = 256;
localparam real    TWO_STEP_PER_PHASE = 5.0;
localparam longint TWO_GROUP_PERIODS  = 4 * (256 + 8);

// Error scale K for N active phases, from the interface table
localparam int TWO_SCALE_A[4] = '{21, 32, 21, 16};
localparam int TWO_SCALE_B[2] = '{11, 16};

function automatic int two_first_phase(int rail);
  return (rail == 1) ? 4 : 0;
endfunction

function automatic int two_full_count(int rail);
  return (rail == 1) ? 2 : 4;
endfunction

function automatic int two_scale(int rail, int nactive);
  if (nactive < 1 || nactive > two_full_count(rail)) return 16;
  return (rail == 1) ? TWO_SCALE_B[nactive-1] : TWO_SCALE_A[nactive-1];
endfunction

function automatic int two_nactive(int rail);
  return int'(u_dut.bvr_seq_nactive[rail*3+:3]);
endfunction

function automatic logic [11:0] two_fault_reg(int rail);
  return (rail == 1) ? BVR_REG_FAULT1 : BVR_REG_FAULT0;
endfunction

// -----------------------------------------------------------------------------
// Start of both rails
// -----------------------------------------------------------------------------
task automatic two_enable(int rail, int mv);
  logic [31:0] data;
  if ($test$plusargs("COEF_TB")) program_comp_default(rail, 1'b1);
  apb_read(rail_reg(rail, BVR_RREG_VSET), data);
  data[9:0] = 10'(mv);
  apb_write(rail_reg(rail, BVR_RREG_VSET), data);
  apb_read(BVR_REG_CTRL, data);
  data[rail] = 1'b1;
  apb_write(BVR_REG_CTRL, data);
  rail_en_pin[rail] = 1'b1;
endtask

// Rails ramp together, each taking its regulation bank on arrival
task automatic two_wait_regulate(bit [1:0] rails, int mv_max);
  logic [31:0] data;
  bit   [1:0]  arrived;
  longint      limit;

  arrived = ~rails;
  // Ramp at one period per mV, then up to 255 periods at the target
  limit   = cycle_count + longint'(mv_max) * BVR_PERIOD_CYCLES + 400 * BVR_PERIOD_CYCLES;
  while (arrived != 2'b11) begin
    for (int r = 0; r < 2; r++) begin
      if (arrived[r]) continue;
      if (rail_state(r) == BVR_RAIL_FAULT) begin
        apb_read(two_fault_reg(r), data);
        tb_fail($sformatf("rail %0d fault 0x%02h in soft start, set point %0d mV, output %.4f V",
                          r, data, bvr_vset_code_o[r*10+:10], u_plant.vout[r]));
      end
      if (rail_state(r) == BVR_RAIL_REGULATE) begin
        arrived[r] = 1'b1;
        if ($test$plusargs("COEF_TB")) program_comp_default(r, 1'b0);
      end
    end
    if (cycle_count > limit) begin
      for (int r = 0; r < 2; r++)
        $display("[%0d] rail %0d state %0d, set point %0d mV, vout %.4f V", cycle_count, r,
                 rail_state(r), bvr_vset_code_o[r*10+:10], u_plant.vout[r]);
      tb_fail($sformatf("rails %b never reached REGULATE", ~arrived));
    end
    wait_cycles(BVR_PERIOD_CYCLES);
  end
endtask

task automatic two_start(int mv_a, int mv_b);
  reset_dut(8);
  wait_cycles(8);
  two_enable(0, mv_a);
  two_enable(1, mv_b);
  two_wait_regulate(2'b11, (mv_a > mv_b) ? mv_a : mv_b);
  for (int r = 0; r < 2; r++)
    $display("[%0d] rail %0d in REGULATE at %.4f V", cycle_count, r, u_plant.vout[r]);
endtask

// -----------------------------------------------------------------------------
// Shared checks
// -----------------------------------------------------------------------------
task automatic two_check_bands(real volts_a, real volts_b, string where);
  real volts[2];
  volts[0] = volts_a;
  volts[1] = volts_b;
  wait_periods(LOOP_SETTLE);
  vout_window_clear();
  wait_periods(LOOP_WINDOW);
  for (int r = 0; r < 2; r++) begin
    $display("[%0d] %s: rail %0d vout %.4f to %.4f V, target %.3f V, N = %0d", cycle_count,
             where, r, vout_low[r], vout_high[r], volts[r], two_nactive(r));
    tb_check(vout_low[r] > volts[r] - LOOP_BAND_V && vout_high[r] < volts[r] + LOOP_BAND_V,
             $sformatf("%s: rail %0d output %.4f to %.4f V outside +-%.0f mV", where, r,
                       vout_low[r], vout_high[r], LOOP_BAND_V * 1.0e3));
    check_no_fault(r, where);
  end
endtask

// Offsets on the tick scale from the period boundary, rail B shifted by a
// half slot of rail A
task automatic two_check_offsets(int rail, string where);
  longint boundary_tick;
  longint offset;
  longint counts[6];
  int     n;
  int     p;
  int     expect_ticks;

  n = two_nactive(rail);
  for (int k = 0; k < 6; k++) counts[k] = u_plant.ls_off_count[k];
  wait_periods(2);
  boundary_tick = LOOP_TICKS_PER_CYCLE * period_cycle;
  for (int rank = 0; rank < two_full_count(rail); rank++) begin
    p = two_first_phase(rail) + rank;
    if (rank < n) begin
      tb_check(u_plant.ls_off_count[p] > counts[p],
               $sformatf("%s: active phase %0d has no LS-off edge", where, p));
      offset = (u_plant.ls_off_tick[p] - boundary_tick) % LOOP_PERIOD_TICKS;
      if (offset < 0) offset += LOOP_PERIOD_TICKS;
      expect_ticks = ((rank * 2 * BVR_PERIOD_TICKS / n + 1) / 2 +
                      ((rail == 1) ? TWO_RAIL_B_SHIFT : 0)) % BVR_PERIOD_TICKS;
      tb_check(offset == longint'(expect_ticks),
               $sformatf("%s: rail %0d N = %0d phase %0d offset %0d ticks, expected %0d", where,
                         rail, n, p, offset, expect_ticks));
    end else begin
      tb_check(u_plant.ls_off_count[p] == counts[p] && !bvr_gate_hs_o[p] && !bvr_gate_ls_o[p],
               $sformatf("%s: shed phase %0d still switching", where, p));
    end
  end
endtask

task automatic two_check_rejects(string where);
  logic [31:0] data;
  for (int c = 0; c < 10; c++) begin
    apb_read(BVR_REG_REJ_CNT + 12'(4 * c), data);
    tb_check(data[15:0] == 16'd0,
             $sformatf("%s: REJ_CNT channel %0d reads %0d", where, c, data[15:0]));
  end
endtask

// -----------------------------------------------------------------------------
// DR-02: both rails at their own set points, every current sample answered
// -----------------------------------------------------------------------------
task automatic test_regulate_two();
  localparam int PERIODS = 300;
  longint requests[6];
  longint answers [6];
  longint dropped [6];
  longint count;
  bit     active;

  set_load(0, 20.0);
  set_load(1, 10.0);
  two_start(600, 1000);
  set_force_n(0, 3, 1'b0);
  wait_periods(40);
  tb_check(two_nactive(0) == 3, $sformatf("rail A FORCE_N = 3 gives N = %0d", two_nactive(0)));
  tb_check(two_nactive(1) == 2, $sformatf("rail B runs N = %0d", two_nactive(1)));
  two_check_offsets(0, "rail A at 3 phases");
  two_check_offsets(1, "rail B");
  two_check_bands(0.6, 1.0, "0.6 V and 1.0 V");

  // Sample counts over a whole number of periods
  apb_write(BVR_REG_CNT_CLEAR, 32'd1);
  @(posedge clk);
  while (u_dut.bvr_dpwm_period !== 1'b1) @(posedge clk);
  for (int p = 0; p < 6; p++) begin
    requests[p] = u_iph_adc.requests[p];
    answers[p]  = u_iph_adc.answers[p];
    dropped[p]  = u_iph_adc.dropped[p];
  end
  wait_periods(PERIODS);
  for (int p = 0; p < 6; p++) begin
    requests[p] = u_iph_adc.requests[p] - requests[p];
    answers[p]  = u_iph_adc.answers[p] - answers[p];
    dropped[p]  = u_iph_adc.dropped[p] - dropped[p];
    active      = (p != 3);
    count       = active ? 2 * PERIODS : 0;
    $display("RESULT regulate_two: phase %0d %0d requests, %0d answers, %0d dropped", p,
             requests[p], answers[p], dropped[p]);
    tb_check(dropped[p] == 0, $sformatf("phase %0d: %0d requests dropped", p, dropped[p]));
    tb_check(requests[p] >= count - 1 && requests[p] <= count + 1,
             $sformatf("phase %0d: %0d current requests in %0d periods, expected %0d", p,
                       requests[p], PERIODS, count));
    tb_check(answers[p] >= requests[p] - 1 && answers[p] <= requests[p] + 1,
             $sformatf("phase %0d: %0d answers for %0d requests", p, answers[p], requests[p]));
  end
  two_check_rejects("0.6 V and 1.0 V");
  check_no_fault(0, "regulate_two");
  check_no_fault(1, "regulate_two");
endtask

// -----------------------------------------------------------------------------
// Error scale at every active count, with one phase on either rail
// -----------------------------------------------------------------------------
int  two_scale_match  [2];
int  two_scale_miss   [2];
bit  two_scale_on;

task automatic two_scale_monitor();
  int     code_q   [2][$];
  int     nact_q   [2][$];
  int     code;
  int     nact;
  int     scaled;

  fork
    while (two_scale_on) begin
      @(posedge clk);
      for (int r = 0; r < 2; r++) begin
        if (u_dut.bvr_fe_err_vld[r] && code_q[r].size() > 0) begin
          code   = code_q[r].pop_front();
          nact   = nact_q[r].pop_front();
          scaled = int'($signed(u_dut.bvr_fe_err[r*16+:16]));
          if (rail_state(r) == BVR_RAIL_REGULATE && nact == two_nactive(r)) begin
            if (scaled == code * two_scale(r, nact)) two_scale_match[r]++;
            else begin
              two_scale_miss[r]++;
              tb_check(1'b0, $sformatf("rail %0d N = %0d: code %0d scaled to %0d, expected %0d",
                                       r, nact, code, scaled, code * two_scale(r, nact)));
            end
          end
        end
        if (bvr_err_vld_i[r]) begin
          code_q[r].push_back(int'($signed(bvr_err_data_i[r*8+:8])));
          nact_q[r].push_back(two_nactive(r));
        end
      end
    end
  join_none
endtask

task automatic test_scale_one();
  int rail;
  int matched;

  set_load(0, 4.0);
  set_load(1, 3.0);
  two_start(800, 800);
  two_scale_on = 1'b1;
  for (int r = 0; r < 2; r++) begin
    two_scale_match[r] = 0;
    two_scale_miss[r]  = 0;
  end
  two_scale_monitor();

  // Every count of each rail, the other rail at full count
  for (int r = 0; r < 2; r++) begin
    rail = r;
    for (int n = 1; n <= two_full_count(rail); n++) begin
      matched = two_scale_match[rail];
      set_force_n(rail, n, 1'b0);
      wait_periods(40);
      tb_check(two_nactive(rail) == n,
               $sformatf("rail %0d FORCE_N = %0d gives N = %0d", rail, n, two_nactive(rail)));
      two_check_offsets(rail, $sformatf("rail %0d at N = %0d", rail, n));
      two_check_bands(0.8, 0.8, $sformatf("rail %0d at N = %0d", rail, n));
      $display("RESULT scale_one: rail %0d N = %0d K = %0d, %0d scaled samples match", rail, n,
               two_scale(rail, n), two_scale_match[rail] - matched);
      tb_check(two_scale_match[rail] - matched > 100,
               $sformatf("rail %0d N = %0d: only %0d scaled samples compared", rail, n,
                         two_scale_match[rail] - matched));
    end
    set_force_n(rail, 0, 1'b0);
    wait_periods(40);
  end
  two_scale_on = 1'b0;
  wait_cycles(2);
  if (u_dut.u_comp_ref.enabled)
    tb_check(u_dut.u_comp_ref.checked_cnt > 10000,
             $sformatf("only %0d duty updates compared", u_dut.u_comp_ref.checked_cnt));
  tb_check(two_scale_miss[0] == 0 && two_scale_miss[1] == 0,
           $sformatf("scaled error mismatches: rail A %0d, rail B %0d", two_scale_miss[0],
                     two_scale_miss[1]));
endtask

// -----------------------------------------------------------------------------
// Error sample to duty command, both rails
// -----------------------------------------------------------------------------
int  two_lat_worst   [2];
int  two_lat_count   [2];
int  two_lat_together;
int  two_lat_off     [2];
bit  two_lat_on;

task automatic two_latency_monitor();
  longint sample_at[2];
  bit     pending  [2];
  bit     together [2];
  int     latency;
  int     expect_cycles;

  pending[0] = 1'b0;
  pending[1] = 1'b0;
  fork
    while (two_lat_on) begin
      @(posedge clk);
      for (int r = 0; r < 2; r++) begin
        if (u_dut.bvr_comp_duty_vld[r] && pending[r]) begin
          latency = int'(cycle_count - sample_at[r]);
          if (latency > two_lat_worst[r]) two_lat_worst[r] = latency;
          two_lat_count[r]++;
          // Rail B waits one cycle for the MAC when both rails sample together
          expect_cycles = TWO_DUTY_LATENCY + ((r == 1 && together[r]) ? 1 : 0);
          if (latency != expect_cycles) two_lat_off[r]++;
          pending[r] = 1'b0;
        end
      end
      for (int r = 0; r < 2; r++) begin
        if (bvr_err_vld_i[r] && rail_state(r) == BVR_RAIL_REGULATE) begin
          tb_check(!pending[r], $sformatf("rail %0d error sample without a duty update", r));
          sample_at[r] = cycle_count;
          pending[r]   = 1'b1;
          together[r]  = &bvr_err_vld_i;
          if (r == 1 && together[r]) two_lat_together++;
        end
      end
    end
  join_none
endtask

task automatic test_latency_two();
  int slot_cycles;
  int rail;

  for (int r = 0; r < 2; r++) begin
    two_lat_worst[r] = 0;
    two_lat_count[r] = 0;
    two_lat_off[r]   = 0;
  end
  two_lat_together = 0;
  set_load(0, 20.0);
  set_load(1, 10.0);
  two_start(800, 1000);
  two_lat_on = 1'b1;
  two_latency_monitor();
  wait_periods(200);
  $display("RESULT latency_two: apart, rail A worst %0d, rail B worst %0d cycles over %0d and %0d samples",
           two_lat_worst[0], two_lat_worst[1], two_lat_count[0], two_lat_count[1]);
  tb_check(two_lat_together == 0, "rails sampled together with equal converter latency");

  // Rail B's converter answers 40 cycles later, together with rail A
  slot_cycles = TWO_RAIL_B_SHIFT / BVR_TICKS_PER_CYC;
  rail        = 1;
  u_err_adc.latency[rail] = TWO_ADC_LATENCY + slot_cycles;
  wait_periods(200);
  two_lat_on = 1'b0;
  wait_cycles(2);
  $display("RESULT latency_two: rail A worst %0d, rail B worst %0d cycles, %0d rail B samples with both rails in one cycle",
           two_lat_worst[0], two_lat_worst[1], two_lat_together);
  for (int r = 0; r < 2; r++) begin
    tb_check(two_lat_count[r] > 360 * two_full_count(r),
             $sformatf("rail %0d: only %0d error samples paired with duty updates", r,
                       two_lat_count[r]));
    tb_check(two_lat_worst[r] <= LOOP_LATENCY_MAX,
             $sformatf("rail %0d: worst latency %0d cycles", r, two_lat_worst[r]));
    tb_check(two_lat_off[r] == 0,
             $sformatf("rail %0d: %0d updates off the specified latency", r, two_lat_off[r]));
  end
  tb_check(two_lat_together > 300,
           $sformatf("only %0d rail B samples arrived with rail A's", two_lat_together));
  if (u_dut.u_comp_ref.enabled)
    tb_check(u_dut.u_comp_ref.checked_cnt > 2000,
             $sformatf("only %0d duty updates compared", u_dut.u_comp_ref.checked_cnt));
  check_no_fault(0, "latency_two");
  check_no_fault(1, "latency_two");
endtask

// -----------------------------------------------------------------------------
// Load step on one rail, the other steady
// -----------------------------------------------------------------------------
task automatic two_load_step(int rail, string name);
  int  other;
  real base   [2];
  real high;
  real droop;
  real overshoot;
  real other_dev;

  other     = 1 - rail;
  base[0]   = 10.0;
  base[1]   = 5.0;
  high      = base[rail] + TWO_STEP_PER_PHASE * two_full_count(rail);
  set_load(0, base[0]);
  set_load(1, base[1]);
  two_start(800, 800);
  wait_periods(LOOP_SETTLE);
  check_no_fault(0, "before step");
  check_no_fault(1, "before step");

  vout_window_clear();
  set_load(rail, high);
  wait_periods(200);
  droop     = 0.8 - vout_low[rail];
  other_dev = (vout_high[other] - 0.8 > 0.8 - vout_low[other]) ? vout_high[other] - 0.8 :
      0.8 - vout_low[other];
  vout_window_clear();
  set_load(rail, base[rail]);
  wait_periods(200);
  overshoot = vout_high[rail] - 0.8;
  if (vout_high[other] - 0.8 > other_dev) other_dev = vout_high[other] - 0.8;
  if (0.8 - vout_low[other] > other_dev) other_dev = 0.8 - vout_low[other];

  $display("RESULT %s: N = %0d, %.0f to %.0f A droop %.1f mV, back overshoot %.1f mV, other rail within %.1f mV",
           name, two_full_count(rail), base[rail], high, droop * 1.0e3, overshoot * 1.0e3,
           other_dev * 1.0e3);
  tb_check(droop < LOOP_STEP_BAND_V, $sformatf("droop %.1f mV", droop * 1.0e3));
  tb_check(overshoot < LOOP_STEP_BAND_V, $sformatf("overshoot %.1f mV", overshoot * 1.0e3));
  tb_check(other_dev < LOOP_BAND_V,
           $sformatf("rail %0d moves %.1f mV on the other rail's step", other, other_dev * 1.0e3));
  two_check_bands(0.8, 0.8, "after the step");
  if ($test$plusargs("COEF_TB") && u_dut.u_comp_ref.enabled)
    tb_check(u_dut.u_comp_ref.bank_switches >= 2,
             $sformatf("reference model saw %0d bank switches for the two regulation banks",
                       u_dut.u_comp_ref.bank_switches));
endtask

task automatic test_load_step_a();
  two_load_step(0, "load_step_a");
endtask

task automatic test_load_step_b();
  two_load_step(1, "load_step_b");
endtask

// -----------------------------------------------------------------------------
// Optimizer
// -----------------------------------------------------------------------------
int     two_opt_clean;
int     two_opt_flagged;
int     two_opt_moves      [2];
int     two_opt_win_clean;
int     two_opt_win_flag;
int     two_opt_win_unsourced;
bit     two_opt_on;

// Clean and flagged groups, windows, and dead-time changes per rail. A flagged
// window counts as unsourced when neither rail showed a flag source in it
// (shoot-through input, error outside ERR_BAND in REGULATE, state or phase-count
// change). Sources are taken from 32 cycles before the window opened, because
// the flag and error inputs reach the estimator a few cycles after the port.
// The window already open when the monitor starts is not counted, because its
// span and the window its load test compares it with began unobserved.
task automatic two_opt_monitor();
  localparam longint SOURCE_SLACK = 32;
  logic [47:0] lh_q;
  logic [47:0] hl_q;
  logic [31:0] data;
  int          rail;
  int          band       [2];
  int          error_code;
  int          nactive_q  [2];
  logic [1:0]  state_q    [2];
  longint      opened_at;
  longint      source_at;

  two_opt_clean         = 0;
  two_opt_flagged       = 0;
  two_opt_moves[0]      = 0;
  two_opt_moves[1]      = 0;
  two_opt_win_clean     = 0;
  two_opt_win_flag      = 0;
  two_opt_win_unsourced = 0;
  for (int r = 0; r < RAILS; r++) begin
    apb_read(rail_reg(r, BVR_RREG_ERR_BAND), data);
    band[r]      = int'(data[BVR_ERR_BAND_LSB+:8]);
    nactive_q[r] = two_nactive(r);
    state_q[r]   = rail_state(r);
  end
  lh_q      = u_dut.bvr_opt_dt_lh;
  hl_q      = u_dut.bvr_opt_dt_hl;
  opened_at = -1;
  source_at = -1;
  fork
    while (two_opt_on) begin
      @(posedge clk);

      // Flag sources of either rail
      if (bvr_shoot_i != 6'd0) source_at = cycle_count;
      for (int r = 0; r < RAILS; r++) begin
        if (bvr_err_vld_i[r] && rail_state(r) == BVR_RAIL_REGULATE) begin
          error_code = int'($signed(bvr_err_data_i[r*8+:8]));
          if (error_code > band[r] || error_code < -band[r]) source_at = cycle_count;
        end
        if (rail_state(r) != state_q[r] || rail_state(r) == BVR_RAIL_SOFT_START ||
            two_nactive(r) != nactive_q[r])
          source_at = cycle_count;
        nactive_q[r] = two_nactive(r);
        state_q[r]   = rail_state(r);
      end

      // Groups and windows
      if (u_dut.bvr_pe_verdict_vld) begin
        if (u_dut.bvr_pe_group_flag) two_opt_flagged++;
        else two_opt_clean++;
      end
      if (u_dut.bvr_pe_win_done && opened_at >= 0) begin
        if (u_dut.bvr_pe_win_flag) begin
          two_opt_win_flag++;
          if (source_at < opened_at - SOURCE_SLACK) begin
            two_opt_win_unsourced++;
            $display("[%0d] flagged window with no flag source since cycle %0d", cycle_count,
                     opened_at);
          end
        end else two_opt_win_clean++;
      end
      if (u_dut.bvr_pe_win_done) opened_at = cycle_count;

      // Dead-time moves
      for (int p = 0; p < 6; p++) begin
        rail = (p >= 4) ? 1 : 0;
        if (u_dut.bvr_opt_dt_lh[p*8+:8] != lh_q[p*8+:8] ||
            u_dut.bvr_opt_dt_hl[p*8+:8] != hl_q[p*8+:8])
          two_opt_moves[rail]++;
      end
      lh_q = u_dut.bvr_opt_dt_lh;
      hl_q = u_dut.bvr_opt_dt_hl;
    end
  join_none
endtask

task automatic two_opt_enable();
  logic [31:0] data;
  apb_read(BVR_REG_OPT_CTRL, data);
  data[0] = 1'b1;
  apb_write(BVR_REG_OPT_CTRL, data);
endtask

// Live dead times and floors, with the plant's best edge for regulating rails
task automatic two_print_dead_times(bit [1:0] rails, string name);
  logic [31:0] data;
  int          rail;
  int          best_lh;
  int          best_hl;
  for (int p = 0; p < 6; p++) begin
    rail = (p >= 4) ? 1 : 0;
    apb_read(BVR_REG_DT_LIVE + 12'(4 * p), data);
    if (rails[rail]) begin
      best_lh = u_plant.dt_best(p, 1'b0, u_load.amps[rail], two_nactive(rail));
      best_hl = u_plant.dt_best(p, 1'b1, u_load.amps[rail], two_nactive(rail));
      $display("RESULT %s: phase %0d DT_LH %0d (best %0d) DT_HL %0d (best %0d) ticks, floors %0d %0d, shoot-through %0d",
               name, p, data[7:0], best_lh, data[15:8], best_hl, data[23:16], data[31:24],
               u_plant.shoot_events[p]);
    end else begin
      $display("RESULT %s: phase %0d DT_LH %0d DT_HL %0d ticks, floors %0d %0d", name, p,
               data[7:0], data[15:8], data[23:16], data[31:24]);
    end
  end
endtask

// Dead-time loss above the plant's own minimum over the dead-time grid, at
// the present load and phase count of each rail
task automatic two_print_excess(bit [1:0] rails, string name);
  real excess;
  for (int r = 0; r < 2; r++) begin
    if (!rails[r]) continue;
    excess = u_plant.pin - u_plant.pin_min_grid(r, u_load.amps[r], two_nactive(r));
    $display("RESULT %s: rail %0d dead-time loss %.3f W above the grid minimum, %.3f %% of input power %.3f W",
             name, r, excess, 100.0 * excess / u_plant.pin, u_plant.pin);
  end
endtask

// Runs until every rail in the mask reports converged, or for a bounded
// number of decisions with +OPT_DECISIONS=<n>
task automatic two_opt_run(bit [1:0] rails, string name);
  logic [31:0] status;
  logic [31:0] decisions;
  longint      start;
  longint      limit;
  int          bound;
  int          groups;
  logic [15:0] last_count;
  bit   [1:0]  seen;
  bit          converged;
  longint      conv_cycles;

  if (!$value$plusargs("OPT_DECISIONS=%d", bound)) bound = 0;
  two_opt_on = 1'b1;
  two_opt_monitor();
  if (opt_ref_on()) opt_readback();
  two_opt_enable();
  start = cycle_count;
  groups = (bound > 0) ? 4 * bound + 8 : 800;
  limit  = cycle_count + longint'(groups) * TWO_GROUP_PERIODS * BVR_PERIOD_CYCLES;
  converged  = 1'b0;
  last_count = '0;
  seen       = '0;
  while (!converged && cycle_count < limit) begin
    wait_periods(256);
    apb_read(BVR_REG_OPT_STATUS, status);
    apb_read(BVR_REG_OPT_DECISIONS, decisions);

    // Converged bits per rail, which must stay set once seen
    for (int r = 0; r < 2; r++) begin
      if (!rails[r]) continue;
      tb_check(!seen[r] || status[BVR_OPT_CONVERGED_LSB+r],
               $sformatf("%s: rail %0d converged bit cleared, OPT_STATUS 0x%08h", name, r, status));
      if (status[BVR_OPT_CONVERGED_LSB+r] && !seen[r]) begin
        seen[r]     = 1'b1;
        conv_cycles = cycle_count - start;
        $display("RESULT %s: rail %0d converged after %.1f ms and %0d decisions", name, r,
                 real'(conv_cycles) * 3.125e-6, decisions[15:0]);
      end
    end
    converged = (bound > 0) ? (decisions[15:0] >= 16'(bound)) : ((seen & rails) == rails);

    if (decisions[15:0] != last_count) begin
      last_count = decisions[15:0];
      $display("[%0d] %s: %0d decisions, OPT_STATUS 0x%08h, phase 0 %0d %0d, phase 4 %0d %0d",
               cycle_count, name, last_count, status, u_dut.bvr_opt_dt_lh[7:0],
               u_dut.bvr_opt_dt_hl[7:0], u_dut.bvr_opt_dt_lh[39:32], u_dut.bvr_opt_dt_hl[39:32]);
    end
    for (int r = 0; r < 2; r++)
      if (rails[r]) check_no_fault(r, name);
    if (test_failed) break;
  end
  $display("RESULT %s: %0d decisions in %.1f ms, %0d clean and %0d flagged groups, %0d clean and %0d flagged windows (%0d unsourced), moves A %0d B %0d, OPT_STATUS 0x%08h",
           name, decisions[15:0], real'(cycle_count - start) * 3.125e-6, two_opt_clean,
           two_opt_flagged, two_opt_win_clean, two_opt_win_flag, two_opt_win_unsourced,
           two_opt_moves[0], two_opt_moves[1], status);
  two_print_dead_times(rails, name);
  two_print_excess(rails, name);
  if (bound > 0) begin
    tb_check(decisions[15:0] >= 16'(bound),
             $sformatf("%0d decisions, %0d expected", decisions[15:0], bound));
  end else begin
    tb_check(converged, $sformatf("rails %b not converged, OPT_STATUS 0x%08h", rails, status));
  end
  tb_check(two_opt_clean > 0, "no clean group");
endtask

// Hold after convergence. Input power and the plant's dead-time loss are
// averaged once per period, and the converged bits must stay set.
task automatic two_opt_hold(bit [1:0] rails, string name);
  logic [31:0] held[6];
  logic [31:0] after;
  logic [31:0] status;
  logic [31:0] decisions_from;
  logic [31:0] decisions_to;
  int          drift;
  int          worst;
  longint      blocks;
  real         pin_sum;
  real         loss_sum;
  real         loss_min;
  real         pin_avg;
  real         pin_min;
  real         excess_pct;
  bit   [1:0]  trim_settled;

  for (int p = 0; p < 6; p++) apb_read(BVR_REG_DT_LIVE + 12'(4 * p), held[p]);
  apb_read(BVR_REG_OPT_DECISIONS, decisions_from);

  // Averages over the hold
  blocks       = longint'(OPT_HOLD_S * CYCLES_PER_S) / longint'(BVR_PERIOD_CYCLES);
  pin_sum      = 0.0;
  loss_sum     = 0.0;
  trim_settled = '0;
  for (longint b = 0; b < blocks; b++) begin
    wait_cycles(BVR_PERIOD_CYCLES);
    pin_sum += u_plant.pin;
    for (int r = 0; r < 2; r++)
      if (rails[r]) loss_sum += u_plant.dt_loss_seen(r, u_load.amps[r], two_nactive(r));
    if (b % 256 == 255) begin
      apb_read(BVR_REG_OPT_STATUS, status);
      trim_settled |= status[BVR_OPT_TRIM_SETTLED_LSB+:2];
      tb_check((status[BVR_OPT_CONVERGED_LSB+:2] & rails) == rails,
               $sformatf("%s: converged bit cleared in the hold, OPT_STATUS 0x%08h", name, status));
    end
  end
  loss_min = 0.0;
  for (int r = 0; r < 2; r++)
    if (rails[r]) loss_min += u_plant.dt_loss_min(r, u_load.amps[r], two_nactive(r));
  pin_avg    = pin_sum / real'(blocks);
  pin_min    = pin_avg - loss_sum / real'(blocks) + loss_min;
  excess_pct = 100.0 * (pin_avg - pin_min) / pin_min;
  apb_read(BVR_REG_OPT_DECISIONS, decisions_to);

  // Dead-time drift over the hold
  worst = 0;
  for (int p = 0; p < 6; p++) begin
    if (!rails[(p >= 4) ? 1 : 0]) continue;
    apb_read(BVR_REG_DT_LIVE + 12'(4 * p), after);
    for (int e = 0; e < 2; e++) begin
      drift = int'(after[e*8+:8]) - int'(held[p][e*8+:8]);
      if (drift < 0) drift = -drift;
      if (drift > worst) worst = drift;
    end
  end

  $display("RESULT %s: hold %.0f ms, input power %.4f W, grid minimum %.4f W, excess %.3f %%, %0d decisions in the hold, largest dead-time drift %0d ticks, trim settled seen %b",
           name, OPT_HOLD_S * 1.0e3, pin_avg, pin_min, excess_pct,
           decisions_to[15:0] - decisions_from[15:0], worst, trim_settled);
  two_print_dead_times(rails, name);
  tb_check(excess_pct < OPT_TARGET_PCT,
           $sformatf("%s: input power %.3f %% above the grid minimum", name, excess_pct));
endtask

task automatic test_opt_conv_two();
  set_load(0, 20.0);
  set_load(1, 10.0);
  two_start(800, 800);
  wait_periods(TWO_OPT_SETTLE);
  two_opt_run(2'b11, "opt_conv_two");
  tb_check(two_opt_moves[0] > 0 && two_opt_moves[1] > 0,
           $sformatf("dead-time moves: rail A %0d, rail B %0d", two_opt_moves[0],
                     two_opt_moves[1]));
  if (!$test$plusargs("OPT_DECISIONS")) two_opt_hold(2'b11, "opt_conv_two");
  two_opt_on = 1'b0;
  check_no_fault(0, "opt_conv_two");
  check_no_fault(1, "opt_conv_two");
  two_opt_check_model("opt_conv_two", 2'b11);
endtask

// Reference model against both rails' decisions
task automatic two_opt_check_model(string name, bit [1:0] rails);
  opt_readback_on = 1'b0;
  opt_check_model(name);
`ifndef BVR_NO_CHECKERS
  if (!opt_ref_on()) return;
  $display("%s: model decisions rail A %0d, rail B %0d", name, u_dut.u_opt_ref.rail_decisions[0],
           u_dut.u_opt_ref.rail_decisions[1]);
  for (int r = 0; r < 2; r++)
    if (rails[r])
      tb_check(u_dut.u_opt_ref.rail_decisions[r] > 0,
               $sformatf("%s: model saw no decision on rail %0d", name, r));
`endif
endtask

// DR-03: rail B off or in fault for whole windows flags none of them and
// gets no turn
task automatic two_opt_rail_a_only(string name);
  two_opt_run(2'b01, name);
  tb_check(two_opt_moves[0] > 0, "rail A dead times never moved");
  tb_check(two_opt_moves[1] == 0,
           $sformatf("rail B dead times moved %0d times with the rail idle", two_opt_moves[1]));
  tb_check(two_opt_clean > two_opt_flagged,
           $sformatf("%0d clean against %0d flagged groups", two_opt_clean, two_opt_flagged));
  if (!$test$plusargs("OPT_DECISIONS")) two_opt_hold(2'b01, name);
  two_opt_on = 1'b0;
  tb_check(two_opt_win_unsourced == 0,
           $sformatf("%0d flagged windows with no flag source", two_opt_win_unsourced));
  check_no_fault(0, name);
  two_opt_check_model(name, 2'b01);
endtask

task automatic test_opt_rail_b_off();
  set_load(0, 20.0);
  reset_dut(8);
  wait_cycles(8);
  two_enable(0, 800);
  two_wait_regulate(2'b01, 800);
  wait_periods(TWO_OPT_SETTLE);
  tb_check(rail_state(1) == BVR_RAIL_OFF, "rail B not OFF");
  two_opt_rail_a_only("opt_rail_b_off");
  tb_check(rail_state(1) == BVR_RAIL_OFF, "rail B left OFF");
endtask

task automatic test_opt_rail_b_fault();
  logic [31:0] data;
  set_load(0, 20.0);
  set_load(1, 5.0);
  two_start(800, 800);

  // Stage fault on phase 4 latches rail B's fault
  @(negedge clk);
  inj_stage_fault[4] = 1'b1;
  wait_cycles(8);
  inj_stage_fault[4] = 1'b0;
  wait_periods(4);
  tb_check(rail_state(1) == BVR_RAIL_FAULT, "rail B not in FAULT after a stage fault");
  apb_read(BVR_REG_FAULT1, data);
  tb_check(data[BVR_FLT_STAGE] == 1'b1, $sformatf("FAULT1 reads 0x%02h", data));
  wait_periods(TWO_OPT_SETTLE);
  two_opt_rail_a_only("opt_rail_b_fault");
  tb_check(rail_state(1) == BVR_RAIL_FAULT, "rail B left FAULT");
endtask

// -----------------------------------------------------------------------------
// A fault on one rail leaves the other regulating
// -----------------------------------------------------------------------------
real two_volts[2];

task automatic two_fault_rail(int rail, string where);
  logic [31:0] data;
  int          other;
  int          phase;
  int          minimum_edges;
  longint      edges;
  logic [5:0]  mask;

  other = 1 - rail;
  phase = two_first_phase(rail) + two_full_count(rail) - 1;
  mask  = '0;
  for (int p = two_first_phase(rail); p < two_first_phase(rail) + two_full_count(rail); p++)
    mask[p] = 1'b1;
  vout_window_clear();
  edges = u_plant.ls_off_count[two_first_phase(other)];

  // Stage fault flag on the rail's last phase, held past qualification
  @(negedge clk);
  inj_stage_fault[phase] = 1'b1;
  wait_cycles(8);
  inj_stage_fault[phase] = 1'b0;
  wait_cycles(4);
  tb_check(rail_state(rail) == BVR_RAIL_FAULT,
           $sformatf("%s: rail %0d state %0d after a stage fault", where, rail, rail_state(rail)));
  for (int i = 0; i < 4 * BVR_PERIOD_CYCLES; i++) begin
    @(posedge clk);
    if (((bvr_gate_hs_o | bvr_gate_ls_o) & mask) != '0) begin
      tb_check(1'b0, $sformatf("%s: rail %0d gates on in FAULT", where, rail));
      break;
    end
  end
  apb_read(two_fault_reg(rail), data);
  tb_check(data == (32'd1 << BVR_FLT_STAGE),
           $sformatf("%s: FAULT%0d reads 0x%02h", where, rail, data));
  apb_read(two_fault_reg(other), data);
  tb_check(data == 32'd0, $sformatf("%s: FAULT%0d reads 0x%02h", where, other, data));

  // The other rail keeps switching and regulating
  minimum_edges = LOOP_SETTLE - 10;
  wait_periods(LOOP_SETTLE);
  edges += longint'(minimum_edges);
  tb_check(u_plant.ls_off_count[two_first_phase(other)] > edges,
           $sformatf("%s: rail %0d stopped switching", where, other));
  tb_check(rail_state(rail) == BVR_RAIL_FAULT, $sformatf("%s: rail %0d left FAULT", where, rail));
  $display("RESULT fault_one_rail: %s, rail %0d output %.4f to %.4f V", where, other,
           vout_low[other], vout_high[other]);
  tb_check(vout_low[other] > two_volts[other] - LOOP_BAND_V &&
           vout_high[other] < two_volts[other] + LOOP_BAND_V,
           $sformatf("%s: rail %0d output %.4f to %.4f V", where, other, vout_low[other],
                     vout_high[other]));
  check_no_fault(other, where);
endtask

task automatic test_fault_one_rail();
  int rail;
  if (!$value$plusargs("FAULT_RAIL=%d", rail)) rail = 1;
  two_volts[0] = 0.8;
  two_volts[1] = 1.0;
  set_load(0, 15.0);
  set_load(1, 8.0);
  two_start(800, 1000);
  wait_periods(100);
  two_fault_rail(rail, $sformatf("rail %0d stage fault", rail));
endtask

// Restart of rail B after its fault is cleared, rail A regulating throughout.
// Rail B's load collapses with its output, as a real load does, so the
// output discharges towards 0 V and not below ground.
task automatic test_fault_restart();
  int rail;
  rail                    = 1;
  u_load.collapse_v[rail] = 0.3;
  two_volts[0] = 0.8;
  two_volts[1] = 1.0;
  set_load(0, 15.0);
  set_load(1, 8.0);
  two_start(800, 1000);
  wait_periods(100);
  two_fault_rail(1, "rail B stage fault");

  $display("[%0d] clearing FAULT1 with rail B output at %.4f V", cycle_count, u_plant.vout[rail]);
  vout_window_clear();
  apb_write(BVR_REG_FAULT1, 32'd1 << BVR_FLT_STAGE);
  apb_write(BVR_REG_IRQ_STATUS, 32'd2);
  wait_periods(2);
  two_wait_regulate(2'b10, 1000);
  tb_check(vout_low[0] > 0.8 - LOOP_BAND_V && vout_high[0] < 0.8 + LOOP_BAND_V,
           $sformatf("rail A output %.4f to %.4f V across rail B's restart", vout_low[0],
                     vout_high[0]));
  two_check_bands(0.8, 1.0, "rail B restarted");
endtask

// -----------------------------------------------------------------------------
// Reset in mid-operation
// -----------------------------------------------------------------------------
// Asserted between clock edges with both rails regulating. Gates are checked
// before the next edge, and the first access is set up in the first cycle
// after release.
task automatic two_reset_mid(bit pins_high);
  logic [31:0] data;
  logic        slverr;

  set_load(0, 15.0);
  set_load(1, 8.0);
  two_start(800, 1000);
  wait_periods(20);
  wait_cycles($urandom_range(0, BVR_PERIOD_CYCLES - 1));
  tb_check(bvr_gate_ls_o != 6'd0 || bvr_gate_hs_o != 6'd0, "no gate on before the reset");

  @(posedge clk);
  #(1000);
  rst_n = 1'b0;
  if (!pins_high) rail_en_pin = '0;
  #(10);
  tb_check(bvr_gate_hs_o === 6'd0 && bvr_gate_ls_o === 6'd0,
           $sformatf("gates hs %b ls %b right after reset assertion", bvr_gate_hs_o,
                     bvr_gate_ls_o));
  @(posedge clk);
  #(10);
  tb_check(bvr_gate_hs_o === 6'd0 && bvr_gate_ls_o === 6'd0, "gates not low in the reset cycle");
  tb_check(bvr_pready_o === 1'b0, "PREADY high in reset");

  repeat (6) @(negedge clk);
  fork
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
    apb_xfer(1'b0, BVR_REG_CTRL, 32'h0, 4'h0, data, slverr);
  join
  tb_check(!slverr, "PSLVERR on the first access after reset");
  tb_check(data === 32'h3, $sformatf("CTRL reads 0x%08h in the first access after reset", data));
  apb_read(BVR_REG_BUILD, data);
  tb_check(data === 32'h0000_2426, $sformatf("BUILD reads 0x%08h", data));
  apb_read(rail_reg(1, BVR_RREG_VSET), data);
  tb_check(data === 32'h0001_0320, $sformatf("rail B VSET reads 0x%08h after reset", data));
  for (int r = 0; r < 2; r++) begin
    apb_read(two_fault_reg(r), data);
    tb_check(data == 32'd0, $sformatf("FAULT%0d reads 0x%02h after reset", r, data));
    tb_check(rail_state(r) != BVR_RAIL_REGULATE,
             $sformatf("rail %0d in REGULATE right after reset", r));
  end
endtask

task automatic test_reset_mid();
  two_reset_mid(1'b0);
  wait_periods(4);
  tb_check(bvr_gate_hs_o === 6'd0 && bvr_gate_ls_o === 6'd0,
           "gates switching after reset with both pins low");
  tb_check(rail_state(0) == BVR_RAIL_OFF && rail_state(1) == BVR_RAIL_OFF,
           "rails not OFF after reset with both pins low");
endtask

// Pins stay high, so both rails restart into their charged outputs and ramp
// from the output voltage to the reset set point of 800 mV
task automatic test_reset_restart();
  two_reset_mid(1'b1);
  two_wait_regulate(2'b11, 1000);
  two_check_bands(0.8, 0.8, "after reset");
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
`define BVR_4P2_TESTS \
  `BVR_TEST(regulate_two) \
  `BVR_TEST(scale_one) \
  `BVR_TEST(latency_two) \
  `BVR_TEST(load_step_a) \
  `BVR_TEST(load_step_b) \
  `BVR_TEST(opt_conv_two) \
  `BVR_TEST(opt_rail_b_off) \
  `BVR_TEST(opt_rail_b_fault) \
  `BVR_TEST(fault_one_rail) \
  `BVR_TEST(fault_restart) \
  `BVR_TEST(reset_mid) \
  `BVR_TEST(reset_restart)
