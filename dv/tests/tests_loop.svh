// =============================================================================
// tests_loop.svh : closed-loop regulation, latency and shedding tests
// =============================================================================

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
localparam real LOOP_BAND_V      = 10.0e-3;
localparam real LOOP_STEP_BAND_V = 30.0e-3;
localparam int  LOOP_LATENCY_MAX = 24;
localparam int  LOOP_SETTLE      = 400;
localparam int  LOOP_WINDOW      = 100;
localparam longint LOOP_PERIOD_TICKS    = 64'(BVR_PERIOD_TICKS);
localparam longint LOOP_TICKS_PER_CYCLE = 64'(BVR_TICKS_PER_CYC);

// Cycle of the latest period boundary, on the plant's tick scale
longint period_cycle;

always @(posedge clk) if (u_dut.bvr_dpwm_period === 1'b1) period_cycle = cycle_count;

task automatic set_force_n(int rail, int n, bit auto_shed);
  logic [31:0] data;
  apb_read(rail_reg(rail, BVR_RREG_SHED), data);
  data[2:0] = 3'(n);
  data[8]   = auto_shed;
  apb_write(rail_reg(rail, BVR_RREG_SHED), data);
endtask

task automatic check_no_fault(int rail, string where);
  logic [31:0] data;
  apb_read((rail != 0) ? BVR_REG_FAULT1 : BVR_REG_FAULT0, data);
  tb_check(data == 32'd0, $sformatf("%s: FAULT%0d reads 0x%02h", where, rail, data));
  tb_check(rail_state(rail) == BVR_RAIL_REGULATE,
           $sformatf("%s: rail %0d state %0d", where, rail, rail_state(rail)));
endtask

// Regulation band over a window of periods after a settle time
task automatic check_band(int rail, real volts, real band, string where);
  wait_periods(LOOP_SETTLE);
  vout_window_clear();
  wait_periods(LOOP_WINDOW);
  $display("[%0d] %s: vout %.4f to %.4f V, target %.3f V", cycle_count, where, vout_low[rail],
           vout_high[rail], volts);
  tb_check(vout_low[rail] > volts - band && vout_high[rail] < volts + band,
           $sformatf("%s: output %.4f to %.4f V outside +-%.0f mV", where, vout_low[rail],
                     vout_high[rail], band * 1.0e3));
  check_no_fault(rail, where);
endtask

// -----------------------------------------------------------------------------
// Plant model alone, open loop
// -----------------------------------------------------------------------------
// Six interleaved phases at a fixed duty and dead time, driven by the
// testbench. The output is compared with the averaged switch-node voltage.
task automatic test_model_plant();
  localparam int  DUTY = 1700;
  localparam int  DT   = 20;
  localparam real LOAD = 30.0;
  int     edge_at[4];
  int     tick;
  int     dt_short;
  real    expect_v;
  real    pout;
  real    efficiency;
  longint shoots_before[6];

  gate_override = 1'b1;
  dt_short      = DT;
  set_load(0, LOAD);
  reset_dut(8);

  fork
    forever begin
      for (int count = 0; count < BVR_PERIOD_CYCLES; count++) begin
        @(posedge clk);
        for (int p = 0; p < 6; p++) begin
          tick       = (p * BVR_PERIOD_TICKS) / 6;
          edge_at[0] = tick;
          edge_at[1] = tick + ((p == 5) ? dt_short : DT);
          edge_at[2] = edge_at[1] + DUTY;
          edge_at[3] = edge_at[2] + DT;
          for (int e = 0; e < 4; e++) begin
            if (edge_at[e] / 32 % BVR_PERIOD_CYCLES == count) begin
              if (e == 0 || e == 3) begin
                tb_gate_ls[p]        = (e == 3);
                tb_fine_ls[p*5+:5]   = 5'(edge_at[e] % 32);
              end else begin
                tb_gate_hs[p]        = (e == 1);
                tb_fine_hs[p*5+:5]   = 5'(edge_at[e] % 32);
              end
            end
          end
        end
      end
    end
  join_none

  wait_periods(2500);
  expect_v = (u_plant.vin * DUTY - 0.7 * 2 * DT) / BVR_PERIOD_TICKS - LOAD * 0.5e-3 / 6.0;
  vout_window_clear();
  wait_periods(20);
  pout       = 0.5 * (vout_low[0] + vout_high[0]) * LOAD;
  efficiency = pout / u_plant.pin;
  $display("model_plant: vout %.4f to %.4f V, expected %.4f V, pin %.3f W, efficiency %.4f",
           vout_low[0], vout_high[0], expect_v, u_plant.pin, efficiency);
  for (int p = 0; p < 6; p++) begin
    $display("model_plant: phase %0d il %.3f A, DT_LH %0d, DT_HL %0d ticks, threshold %.3f ns",
             p, u_plant.il_avg[p], u_plant.dt_lh_seen[p], u_plant.dt_hl_seen[p],
             u_plant.t_shoot[p] * 1.0e9);
    tb_check(u_plant.dt_lh_seen[p] == DT && u_plant.dt_hl_seen[p] == DT,
             $sformatf("phase %0d dead times not seen as %0d ticks", p, DT));
    tb_check(u_plant.il_avg[p] > 4.0 && u_plant.il_avg[p] < 6.0,
             $sformatf("phase %0d current %.3f A", p, u_plant.il_avg[p]));
    tb_check(u_plant.shoot_events[p] == 0, $sformatf("phase %0d shoot-through", p));
    shoots_before[p] = u_plant.shoot_events[p];
  end
  tb_check(vout_low[0] > expect_v - 5.0e-3 && vout_high[0] < expect_v + 5.0e-3,
           "output differs from the averaged model");
  tb_check(efficiency > 0.85 && efficiency < 0.995, "efficiency out of range");

  // Dead time below every part threshold on one phase
  dt_short = 8;
  wait_periods(4);
  tb_check(u_plant.shoot_events[5] >= 3, "no shoot-through at 8 ticks");
  tb_check(u_plant.shoot_events[0] == shoots_before[0], "shoot-through on a healthy phase");
  tb_check(u_plant.dt_lh_seen[5] == 8, "short dead time not seen");
  $display("model_plant: phase 5 at 8 ticks, %0d shoot-through events, pin %.3f W",
           u_plant.shoot_events[5], u_plant.pin);
endtask

// -----------------------------------------------------------------------------
// Soft start and regulation
// -----------------------------------------------------------------------------
task automatic run_regulate(int mv);
  real volts;
  real loads[4] = '{0.0, 20.0, 60.0, 90.0};

  volts = 1.0e-3 * mv;
  reset_dut(8);
  start_rail(0, mv);
  $display("[%0d] rail 0 in REGULATE at %0d mV, vout %.4f V", cycle_count, mv, u_plant.vout[0]);
  for (int i = 0; i < 4; i++) begin
    load_ramp(0, loads[i], 20.0);
    check_band(0, volts, LOOP_BAND_V, $sformatf("%0d mV at %.0f A", mv, loads[i]));
  end
endtask

task automatic test_regulate_600();
  run_regulate(600);
endtask

task automatic test_regulate_800();
  run_regulate(800);
endtask

task automatic test_regulate_1000();
  run_regulate(1000);
endtask

// -----------------------------------------------------------------------------
// Error sample to duty command latency
// -----------------------------------------------------------------------------
task automatic test_latency();
  longint sample_at;
  bit     pending;
  int     latency;
  int     worst;
  int     samples;
  bit     monitor_on;

  worst      = 0;
  samples    = 0;
  pending    = 1'b0;
  monitor_on = 1'b1;
  reset_dut(8);

  fork
    while (monitor_on) begin
      @(posedge clk);
      if (u_dut.bvr_comp_duty_vld[0] && pending) begin
        latency = int'(cycle_count - sample_at);
        if (latency > worst) worst = latency;
        samples++;
        pending = 1'b0;
      end
      if (bvr_err_vld_i[0] && (rail_state(0) == BVR_RAIL_SOFT_START ||
                               rail_state(0) == BVR_RAIL_REGULATE)) begin
        if (pending) tb_check(1'b0, "error sample without a duty update");
        sample_at = cycle_count;
        pending   = 1'b1;
      end
    end
  join_none

  set_load(0, 20.0);
  start_rail(0, 800);
  wait_periods(200);
  monitor_on = 1'b0;
  wait_cycles(2);
  $display("latency: %0d error samples, worst %0d cycles from bvr_err_vld_i to bvr_comp_duty_vld",
           samples, worst);
  tb_check(samples > 1000, $sformatf("only %0d error samples paired with duty updates", samples));
  tb_check(worst <= LOOP_LATENCY_MAX, $sformatf("worst latency %0d cycles", worst));
endtask

// -----------------------------------------------------------------------------
// Load steps
// -----------------------------------------------------------------------------
task automatic run_load_step(int nactive, output real droop, output real overshoot);
  reset_dut(8);
  set_load(0, 20.0);
  start_rail(0, 800);
  set_force_n(0, nactive, 1'b0);
  wait_periods(LOOP_SETTLE);
  check_no_fault(0, "before step");
  tb_check(int'(u_dut.bvr_seq_nactive[2:0]) == nactive,
           $sformatf("active count %0d, forced %0d", u_dut.bvr_seq_nactive[2:0], nactive));

  vout_window_clear();
  set_load(0, 50.0);
  wait_periods(200);
  droop = 0.8 - vout_low[0];
  vout_window_clear();
  set_load(0, 20.0);
  wait_periods(200);
  overshoot = vout_high[0] - 0.8;
  check_no_fault(0, "after step");
endtask

task automatic test_load_step();
  real droop;
  real overshoot;
  run_load_step(6, droop, overshoot);
  $display("load_step: N = 6, 20 to 50 A droop %.1f mV, 50 to 20 A overshoot %.1f mV",
           droop * 1.0e3, overshoot * 1.0e3);
  tb_check(droop < LOOP_STEP_BAND_V, $sformatf("droop %.1f mV", droop * 1.0e3));
  tb_check(overshoot < LOOP_STEP_BAND_V, $sformatf("overshoot %.1f mV", overshoot * 1.0e3));
endtask

// Documented check: only a fault or a loop that does not settle fails it.
task automatic test_shed_step();
  real droop;
  real overshoot;
  run_load_step(3, droop, overshoot);
  $display("shed_step: N = 3, 20 to 50 A droop %.1f mV, 50 to 20 A overshoot %.1f mV",
           droop * 1.0e3, overshoot * 1.0e3);
  check_band(0, 0.8, LOOP_BAND_V, "shed_step settled");
endtask

// -----------------------------------------------------------------------------
// Phase shedding and offsets
// -----------------------------------------------------------------------------
// Offsets are read from the latest LS-off edge of every active phase, taken
// relative to rank 0, which starts on the period boundary.
task automatic check_offsets(int rail, string where);
  longint boundary_tick;
  int     n;
  int     expect_ticks;
  longint offset;
  longint counts[6];

  n = int'(u_dut.bvr_seq_nactive[rail*3+:3]);
  for (int p = 0; p < 6; p++) counts[p] = u_plant.ls_off_count[p];
  wait_periods(2);
  for (int p = 0; p < 6; p++) begin
    if (u_plant.rail_of[p] != rail) continue;
    if (p < n) begin
      tb_check(u_plant.ls_off_count[p] > counts[p],
               $sformatf("%s: active phase %0d has no LS-off edge", where, p));
      offset       = (u_plant.ls_off_tick[p] - u_plant.ls_off_tick[0]) % LOOP_PERIOD_TICKS;
      if (offset < 0) offset += LOOP_PERIOD_TICKS;
      expect_ticks = (p * 2 * BVR_PERIOD_TICKS / n + 1) / 2;
      tb_check(offset == longint'(expect_ticks),
               $sformatf("%s: N = %0d phase %0d offset %0d ticks, expected %0d", where, n, p,
                         offset, expect_ticks));
    end else begin
      tb_check(u_plant.ls_off_count[p] == counts[p] && !bvr_gate_hs_o[p] && !bvr_gate_ls_o[p],
               $sformatf("%s: shed phase %0d still switching", where, p));
    end
  end
  boundary_tick = LOOP_TICKS_PER_CYCLE * period_cycle;
  offset        = (u_plant.ls_off_tick[0] - boundary_tick) % LOOP_PERIOD_TICKS;
  if (offset < 0) offset += LOOP_PERIOD_TICKS;
  tb_check(n == 0 || offset == 0,
           $sformatf("%s: rank 0 LS-off at tick %0d of the period", where, offset));
endtask

// A single phase runs with the error scaled by 96, on its own.
task automatic test_shed_single();
  reset_dut(8);
  set_load(0, 8.0);
  start_rail(0, 800);
  wait_periods(100);
  set_force_n(0, 1, 1'b0);
  wait_periods(40);
  tb_check(int'(u_dut.bvr_seq_nactive[2:0]) == 1,
           $sformatf("FORCE_N = 1 gives N = %0d", u_dut.bvr_seq_nactive[2:0]));
  check_offsets(0, "FORCE_N = 1");
  check_band(0, 0.8, LOOP_BAND_V, "single phase at 8 A");
  set_force_n(0, 6, 1'b0);
  wait_periods(40);
  check_offsets(0, "FORCE_N = 6 after 1");
  check_no_fault(0, "single phase");
endtask

task automatic test_shed_add();
  int sequence_n[9] = '{5, 4, 3, 2, 3, 4, 5, 6, 3};
  int n_seen;
  int changes;

  reset_dut(8);
  set_load(0, 8.0);
  start_rail(0, 800);
  wait_periods(100);
  check_offsets(0, "all phases");

  // Forced counts, down and up
  foreach (sequence_n[i]) begin
    set_force_n(0, sequence_n[i], 1'b0);
    wait_periods(40);
    tb_check(int'(u_dut.bvr_seq_nactive[2:0]) == sequence_n[i],
             $sformatf("FORCE_N = %0d gives N = %0d", sequence_n[i], u_dut.bvr_seq_nactive[2:0]));
    check_offsets(0, $sformatf("FORCE_N = %0d", sequence_n[i]));
  end
  check_no_fault(0, "forced shedding");

  // Automatic shedding at 25 A settles at three phases
  set_force_n(0, 6, 1'b0);
  wait_periods(40);
  set_load(0, 25.0);
  set_force_n(0, 0, 1'b1);
  n_seen  = 6;
  changes = 0;
  for (int i = 0; i < 1200 && n_seen != 3; i++) begin
    wait_periods(1);
    if (int'(u_dut.bvr_seq_nactive[2:0]) != n_seen) begin
      n_seen = int'(u_dut.bvr_seq_nactive[2:0]);
      changes++;
      wait_periods(20);
      check_offsets(0, $sformatf("AUTO shed to %0d", n_seen));
    end
  end
  tb_check(n_seen == 3, $sformatf("AUTO at 25 A left N = %0d", n_seen));

  // Automatic adding on a load rise
  load_ramp(0, 60.0, 200.0);
  for (int i = 0; i < 1200; i++) begin
    wait_periods(1);
    if (int'(u_dut.bvr_seq_nactive[2:0]) != n_seen) begin
      n_seen = int'(u_dut.bvr_seq_nactive[2:0]);
      changes++;
      wait_periods(20);
      check_offsets(0, $sformatf("AUTO add to %0d", n_seen));
    end
  end
  tb_check(n_seen >= 4, $sformatf("AUTO at 60 A left N = %0d", n_seen));
  $display("shed_add: %0d automatic changes, final N = %0d", changes, n_seen);
  check_no_fault(0, "automatic shedding");
endtask

// -----------------------------------------------------------------------------
// DR-01: no rejects in steady regulation
// -----------------------------------------------------------------------------
task automatic check_rejects(string where);
  logic [31:0] data;
  for (int c = 0; c < 10; c++) begin
    if (c == 1 && RAILS == 1) continue;
    apb_read(BVR_REG_REJ_CNT + 12'(4 * c), data);
    tb_check(data[15:0] == 16'd0, $sformatf("%s: REJ_CNT channel %0d reads %0d", where, c,
                                            data[15:0]));
  end
endtask

task automatic test_dr01_no_reject();
  u_vi_adc.noise_lsb[0] = 0.0;
  reset_dut(8);
  set_load(0, 20.0);
  start_rail(0, 800);
  wait_periods(LOOP_SETTLE);
  apb_write(BVR_REG_CNT_CLEAR, 32'd1);
  wait_periods(300);
  check_rejects("20 A");
  load_ramp(0, 60.0, 20.0);
  wait_periods(LOOP_SETTLE);
  apb_write(BVR_REG_CNT_CLEAR, 32'd1);
  wait_periods(300);
  check_rejects("60 A");
  check_no_fault(0, "dr01");
endtask

// -----------------------------------------------------------------------------
// DR-06: sharing with one high sense, cycle-by-cycle overcurrent
// -----------------------------------------------------------------------------
task automatic test_dr06_share();
  localparam int HIGH = 2;
  localparam int CUT  = 3;
  real         others;
  real         reading;
  int          trim[6];
  int          trim_sum;
  int          width_before;
  longint      pulses;
  logic [31:0] oc_before;
  logic [31:0] oc_after;

  reset_dut(8);
  start_rail(0, 800);
  load_ramp(0, 30.0, 20.0);
  wait_periods(100);
  u_iph_adc.gain[HIGH] = 1.25;
  wait_periods(LOOP_SETTLE);

  // Sharing trims the high reader down
  trim_sum = 0;
  others   = 0.0;
  for (int p = 0; p < 6; p++) begin
    trim[p] = int'($signed(u_dut.bvr_prot_trim[p*10+:10]));
    trim_sum += trim[p];
    if (p != HIGH) others += u_plant.il_avg[p] / 5.0;
    $display("dr06: phase %0d trim %0d ticks, il %.3f A", p, trim[p], u_plant.il_avg[p]);
  end
  reading = 1.25 * u_plant.il_avg[HIGH];
  // The loop equalizes sensed currents, so the phase that reads high carries
  // less real current. The sign of its steady trim is not specified, because
  // the phase current integrates the trim and settles at a tiny residue.
  tb_check(u_plant.il_avg[HIGH] < 0.9 * others,
           $sformatf("high reader carries %.3f A against %.3f A on the others",
                     u_plant.il_avg[HIGH], others));
  tb_check(trim_sum > -8 && trim_sum < 8, $sformatf("trims sum to %0d", trim_sum));
  tb_check(reading > 0.9 * others && reading < 1.1 * others,
           $sformatf("sensed current %.3f A against %.3f A on the others", reading, others));
  check_no_fault(0, "sharing");

  // One raw sample over OC_LIMIT taken in the middle of a high-side pulse
  apb_read(BVR_REG_OC_CNT, oc_before);
  wait (bvr_gate_hs_o[CUT] == 1'b0);
  wait (bvr_gate_hs_o[CUT] == 1'b1);
  width_before = u_plant.hs_width[CUT];
  pulses       = u_plant.hs_pulses[CUT];
  u_iph_adc.force_code(CUT, 450, 1);
  wait (u_plant.hs_pulses[CUT] != pulses);
  $display("dr06: phase %0d pulse %0d ticks after the cut, %0d before", CUT,
           u_plant.hs_width[CUT], width_before);
  tb_check(u_plant.hs_width[CUT] < width_before - 64,
           $sformatf("pulse with the over-limit sample lasts %0d ticks, nominal %0d",
                     u_plant.hs_width[CUT], width_before));
  wait_periods(4);
  apb_read(BVR_REG_OC_CNT, oc_after);
  tb_check(oc_after[15:0] == oc_before[15:0] + 16'd1,
           $sformatf("OC_CNT moves from %0d to %0d", oc_before[15:0], oc_after[15:0]));
  wait_periods(100);
  check_no_fault(0, "overcurrent cut");
endtask

// -----------------------------------------------------------------------------
// DR-07: input V and I sample walk
// -----------------------------------------------------------------------------
task automatic test_dr07_walk();
  localparam int PERIODS = 64;
  int  first  [PERIODS];
  int  second [PERIODS];
  int  found  [PERIODS];
  int  count;
  int  period;
  int  low;
  int  high;
  int  distinct;
  bit  seen   [BVR_PERIOD_CYCLES];
  real slot;

  reset_dut(8);
  set_load(0, 20.0);
  start_rail(0, 800);
  wait_periods(20);

  // Positions are counter values, 0 in the period-boundary cycle
  for (int k = 0; k < PERIODS; k++) begin
    found[k]  = 0;
    first[k]  = -1;
    second[k] = -1;
  end
  count  = 0;
  period = -1;
  while (period < PERIODS) begin
    @(posedge clk);
    if (u_dut.bvr_dpwm_period === 1'b1) begin
      count = 0;
      period++;
    end else count++;
    if (period >= 0 && period < PERIODS) begin
      if (bvr_vin_req_o) begin
        tb_check(bvr_iin_req_o, "input V request without input I request");
        if (found[period] == 0) first[period] = count;
        else second[period] = count;
        found[period]++;
      end else tb_check(!bvr_iin_req_o, "input I request without input V request");
    end
  end

  slot = real'(BVR_PERIOD_CYCLES) / 6.0;
  low  = BVR_PERIOD_CYCLES;
  high = -1;
  for (int c = 0; c < BVR_PERIOD_CYCLES; c++) seen[c] = 1'b0;
  for (int k = 0; k < PERIODS; k++) begin
    tb_check(found[k] == 2, $sformatf("period %0d has %0d V/I requests", k, found[k]));
    tb_check(second[k] - first[k] == 160,
             $sformatf("period %0d requests at %0d and %0d", k, first[k], second[k]));
    if (k >= 32) tb_check(first[k] == first[k-32], $sformatf("walk does not repeat at %0d", k));
    if (first[k] >= 0) begin
      seen[first[k]] = 1'b1;
      if (first[k] < low) low = first[k];
      if (first[k] > high) high = first[k];
    end
  end
  distinct = 0;
  for (int c = 0; c < BVR_PERIOD_CYCLES; c++) distinct += seen[c];
  $display("dr07_walk: first request at cycles %0d to %0d, %0d distinct over 32 periods", low,
           high, distinct);
  tb_check(high - low <= int'($ceil(slot)) && real'(high - low) >= slot * 31.0 / 32.0 - 2.0,
           $sformatf("walk spans %0d cycles, slot is %.1f", high - low, slot));
  tb_check(distinct >= 16, $sformatf("only %0d distinct instants", distinct));
endtask

// -----------------------------------------------------------------------------
// Light-load duty movement
// -----------------------------------------------------------------------------
// The duty command of a rail in REGULATE at 0.1 A and 2 A is watched over
// STEADY_PERIODS periods. Its move from one error sample to the next must
// stay within the FROZEN reset value of FE_ERR_FROZEN (256 ticks), the move
// that the frozen-converter check reads as the loop driving a dead output.
// The spread of the command and of the high-side pulses is reported.
localparam int STEADY_PERIODS     = 200;
localparam int STEADY_LIMIT_TICKS = 256;
localparam int STEADY_MV          = 800;

bit     steady_watch;
int     steady_rail;
int     steady_count;
int     steady_last;
int     steady_low;
int     steady_high;
int     steady_jump;
int     steady_width_low;
int     steady_width_high;
int     steady_width_last;
int     steady_width_jump;
int     steady_widths;
longint steady_pulses[6];

initial steady_watch = 1'b0;

always @(posedge clk) begin
  if (steady_watch) begin
    if (u_dut.bvr_comp_duty_vld[steady_rail]) begin
      int duty;
      duty = int'(u_dut.bvr_comp_duty[steady_rail*14+:14]);
      if (steady_count > 0 && (duty - steady_last > steady_jump || steady_last - duty > steady_jump))
        steady_jump = (duty > steady_last) ? duty - steady_last : steady_last - duty;
      if (duty < steady_low) steady_low = duty;
      if (duty > steady_high) steady_high = duty;
      steady_last = duty;
      steady_count++;
    end
    for (int p = 0; p < 6; p++) begin
      int width;
      if (u_plant.rail_of[p] != steady_rail || u_plant.hs_pulses[p] == steady_pulses[p]) continue;
      steady_pulses[p] = u_plant.hs_pulses[p];
      width = u_plant.hs_width[p];
      if (steady_widths > 0 && (width - steady_width_last > steady_width_jump ||
                                steady_width_last - width > steady_width_jump))
        steady_width_jump = (width > steady_width_last) ? width - steady_width_last :
                                                          steady_width_last - width;
      if (width < steady_width_low) steady_width_low = width;
      if (width > steady_width_high) steady_width_high = width;
      steady_width_last = width;
      steady_widths++;
    end
  end
end

// Error samples per period of a rail
function automatic int steady_slots(int rail);
  if (RAILS == 1) return 6;
  return (rail == 1) ? 2 : 4;
endfunction

task automatic steady_measure(int rail, real amps, string where);
  set_load(rail, amps);
  wait_periods(LOOP_SETTLE);
  check_no_fault(rail, where);
  steady_rail       = rail;
  steady_count      = 0;
  steady_low        = 1 << 20;
  steady_high       = -1;
  steady_jump       = 0;
  steady_widths     = 0;
  steady_width_low  = 1 << 20;
  steady_width_high = -1;
  steady_width_jump = 0;
  for (int p = 0; p < 6; p++) steady_pulses[p] = u_plant.hs_pulses[p];
  steady_watch = 1'b1;
  wait_periods(STEADY_PERIODS);
  steady_watch = 1'b0;
  $display("RESULT %s: duty command largest move %.1f cycles from sample to sample, spread %.1f cycles (%0d to %0d ticks, %0d updates)",
           where, real'(steady_jump) / 32.0, real'(steady_high - steady_low) / 32.0, steady_low,
           steady_high, steady_count);
  $display("RESULT %s: high-side pulse largest move %.1f cycles from slot to slot, spread %.1f cycles (%0d pulses)",
           where, real'(steady_width_jump) / 32.0,
           real'(steady_width_high - steady_width_low) / 32.0, steady_widths);
  tb_check(steady_count >= STEADY_PERIODS * steady_slots(rail) - 2,
           $sformatf("%s: only %0d duty updates", where, steady_count));
  tb_check(steady_jump <= STEADY_LIMIT_TICKS,
           $sformatf("%s: duty command moved %0d ticks between samples", where, steady_jump));
  check_no_fault(rail, where);
endtask

task automatic run_duty_steady(int rail);
  string name;
  name = (RAILS == 1) ? "six-phase rail" : ((rail == 1) ? "rail B" : "rail A");
  reset_dut(8);
  set_load(rail, 0.1);
  start_rail(rail, STEADY_MV);
  steady_measure(rail, 0.1, $sformatf("duty_steady %s at 0.1 A", name));
  steady_measure(rail, 2.0, $sformatf("duty_steady %s at 2 A", name));
endtask

task automatic test_duty_steady();
  run_duty_steady(0);
endtask

task automatic test_duty_steady_a();
  if (RAILS != 2) tb_fail("duty_steady_a needs the 4+2 build");
  run_duty_steady(0);
endtask

task automatic test_duty_steady_b();
  if (RAILS != 2) tb_fail("duty_steady_b needs the 4+2 build");
  run_duty_steady(1);
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
// Tests of this file, one initial block each in tb_top
`define BVR_LOOP_TESTS \
  `BVR_TEST(model_plant) \
  `BVR_TEST(regulate_600) \
  `BVR_TEST(regulate_800) \
  `BVR_TEST(regulate_1000) \
  `BVR_TEST(latency) \
  `BVR_TEST(load_step) \
  `BVR_TEST(shed_step) \
  `BVR_TEST(shed_add) \
  `BVR_TEST(shed_single) \
  `BVR_TEST(dr01_no_reject) \
  `BVR_TEST(dr06_share) \
  `BVR_TEST(dr07_walk) \
  `BVR_TEST(duty_steady) \
  `BVR_TEST(duty_steady_a) \
  `BVR_TEST(duty_steady_b)

