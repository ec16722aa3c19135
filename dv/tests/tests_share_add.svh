// =============================================================================
// tests_share_add.svh : sharing trim of phases added at a boundary
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
localparam int          SHARE_MV               = 790;
localparam int          SHARE_MV_B             = 1000;
localparam real         SHARE_LOAD_AMPS        = 20.0;
localparam real         SHARE_LOAD_AMPS_TWO[2] = '{12.0, 8.0};
localparam int          SHARE_SETTLE           = 20;
localparam int          SHARE_SHED_SETTLE      = 8;
localparam int          SHARE_LEVEL_PERIODS    = 2;
localparam int          SHARE_HOLD_PERIODS     = 4;
localparam int          SHARE_COUNT_LIMIT      = 6;
localparam int          SHARE_PULSE_LIMIT      = 4;
localparam int          SHARE_WRITE_CNT        = 100;
localparam logic [31:0] SHARE_RESET            = 32'h0100_0016;
localparam logic [31:0] SHARE_SHED_TWO         = 32'h0040_0002;
localparam logic [31:0] SHARE_SHED_ALL         = 32'h0040_0000;
localparam logic [31:0] SHARE_SHED_AUTO        = 32'h0040_0100;
localparam int          SHARE_CODE             = 100;
localparam int          SHARE_CODE_HIGH        = 300;
localparam int          SHARE_ADD_THR          = 1023;
localparam int          SHARE_ERR_BAND         = 2;
localparam int          SHARE_ERR_OUT          = -4;

// -----------------------------------------------------------------------------
// First-pulse monitor
// -----------------------------------------------------------------------------
// Pulses are stamped on the tick scale of the Interface Specification,
// section 2.2, as 32 x the cycle that shows the new level plus its fine code.
bit         share_on;
bit   [5:0] share_added;
logic [5:0] share_hs_q;
bit   [5:0] share_latch_q;
int         share_latch_duty [6];
bit         share_latch_known[6];
longint     share_add_cycle  [6];
longint     share_rise_cycle [6];
longint     share_rise_tick  [6];
int         share_pulse_duty [6];
bit         share_pulse_known[6];
int         share_width      [6];
bit         share_measured   [6];

initial share_on = 1'b0;

function automatic int share_rail_of(int phase);
  return (RAILS == 2 && phase >= 4) ? 1 : 0;
endfunction

function automatic int share_rail_a_phases();
  return (RAILS == 2) ? 4 : 6;
endfunction

// Duty of the compensator reference model, known when one assumption about
// the bank in use is left
function automatic bit share_model_known(int rail);
  return u_dut.u_comp_ref.hyps[rail].size() == 1;
endfunction

function automatic int share_model_duty(int rail);
  if (u_dut.u_comp_ref.hyps[rail].size() == 0) return -1;
  return int'(u_dut.u_comp_ref.hyps[rail][0].u_hist[0] >>> 8);
endfunction

// The model takes a duty update at the clock edge that ends its cycle, so the
// duty held in a latch cycle is read from it one cycle later.
always @(negedge clk) begin
  if (rst_n === 1'b1 && share_on) begin
    for (int p = 0; p < 6; p++) begin
      longint now_hs;
      now_hs = 32 * cycle_count + longint'(bvr_fine_hs_o[p*5+:5]);

      if (share_latch_q[p]) begin
        share_latch_known[p] = share_model_known(share_rail_of(p));
        share_latch_duty[p]  = share_model_duty(share_rail_of(p));
      end
      share_latch_q[p] = u_dut.bvr_dpwm_latch[p];

      if (share_added[p] && share_add_cycle[p] < 0 && u_dut.bvr_seq_phase_on[p])
        share_add_cycle[p] = cycle_count;
      if (share_added[p] && !share_measured[p]) begin
        if (bvr_gate_hs_o[p] && !share_hs_q[p]) begin
          share_rise_cycle[p]  = cycle_count;
          share_rise_tick[p]   = now_hs;
          share_pulse_duty[p]  = share_latch_duty[p];
          share_pulse_known[p] = share_latch_known[p];
        end
        if (!bvr_gate_hs_o[p] && share_hs_q[p] && share_rise_cycle[p] >= 0) begin
          share_width[p]    = int'(now_hs - share_rise_tick[p]);
          share_measured[p] = 1'b1;
        end
      end
    end
  end
  share_hs_q = bvr_gate_hs_o;
end

task automatic share_arm(bit [5:0] added, string name);
  for (int p = 0; p < 6; p++) begin
    if (added[p])
      tb_check(!u_dut.bvr_seq_phase_on[p] && !bvr_gate_hs_o[p] && !bvr_gate_ls_o[p],
               $sformatf("%s: phase %0d not off before the add", name, p));
    share_latch_q[p]     = 1'b0;
    share_latch_duty[p]  = -1;
    share_latch_known[p] = 1'b0;
    share_add_cycle[p]   = -1;
    share_rise_cycle[p]  = -1;
    share_pulse_duty[p]  = -1;
    share_pulse_known[p] = 1'b0;
    share_width[p]       = -1;
    share_measured[p]    = 1'b0;
  end
  share_added = added;
  share_hs_q  = bvr_gate_hs_o;
  share_on    = 1'b1;
endtask

// -----------------------------------------------------------------------------
// Steps
// -----------------------------------------------------------------------------
task automatic share_start();
  reset_dut(8);
  wait_cycles(8);
  if (RAILS == 2) begin
    for (int r = 0; r < 2; r++) set_load(r, SHARE_LOAD_AMPS_TWO[r]);
    two_start(SHARE_MV, SHARE_MV_B);
  end else begin
    set_load(0, SHARE_LOAD_AMPS);
    start_rail(0, SHARE_MV);
  end
  wait_periods(SHARE_SETTLE);
endtask

// Every later error sample of rail A reads 0, and every phase-current sample
// of its phases reads code
task automatic share_hold_converters(int code);
  u_err_adc.stuck_code[0] = 0;
  u_err_adc.stuck_en[0]   = 1'b1;
  for (int p = 0; p < share_rail_a_phases(); p++) begin
    u_iph_adc.stuck_code[p] = code;
    u_iph_adc.stuck_en[p]   = 1'b1;
  end
endtask

task automatic share_wait_active(int rail, int count, string name);
  longint limit;
  limit = cycle_count + longint'(SHARE_COUNT_LIMIT) * BVR_PERIOD_CYCLES;
  while (int'(u_dut.bvr_seq_nactive[rail*3+:3]) != count) begin
    @(negedge clk);
    if (cycle_count > limit)
      tb_fail($sformatf("%s: rail %0d never reached %0d phases", name, rail, count));
  end
endtask

task automatic share_write_at(int count, logic [11:0] addr, logic [31:0] data);
  edge_wait_cnt(count);
  apb_write(addr, data);
endtask

// Zero error samples alone can leave the filter history ramping by one to
// three 1/256 ticks per sample, because its shift rounds toward minus
// infinity, and DUTY then steps by one tick every few tens of periods. A bank
// that repeats u[n-1] is run for a few samples to level the history, and the
// reset bank then holds the duty exactly.
task automatic share_level_history(int rail);
  logic [31:0] bank[4];
  for (int i = 0; i < 4; i++) apb_read(rail_reg(rail, BVR_RREG_COEF01 + 12'(4 * i)), bank[i]);
  program_comp(rail, 16'd0, 16'd0, 16'd0, 16'd1, 16'd0, 16'd0, 5'd0);
  wait_periods(SHARE_LEVEL_PERIODS);
  program_comp(rail, bank[0][15:0], bank[0][31:16], bank[1][15:0], bank[1][31:16],
               bank[2][15:0], bank[2][31:16], bank[3][4:0]);
endtask

// Pulse width of the Interface Specification, section 4.1, with effective
// dead times from DT_LIVE
task automatic share_expected(int phase, int duty, int trim, output int width);
  logic [31:0] data;
  int          min_pulse;
  int          dt_lh;
  int          dt_hl;
  int          d_min;
  int          d_max;

  apb_read(BVR_REG_PWM_CFG, data);
  min_pulse = int'(data[BVR_PWM_MIN_PULSE_LSB+:8]);
  apb_read(BVR_REG_DT_LIVE + 12'(4 * phase), data);
  dt_lh = share_dead_time(int'(data[BVR_DT_LH_LSB+:8]), int'(data[BVR_DT_FLOOR_LH_LSB+:8]));
  dt_hl = share_dead_time(int'(data[BVR_DT_HL_LSB+:8]), int'(data[BVR_DT_FLOOR_HL_LSB+:8]));
  d_min = BVR_TICKS_PER_CYC + min_pulse;
  d_max = BVR_PERIOD_TICKS - dt_lh - dt_hl - d_min;
  width = duty + trim;
  if (width < d_min) width = d_min;
  if (width > d_max) width = d_max;
endtask

function automatic int share_dead_time(int command, int floor_value);
  int value;
  value = (command > floor_value) ? command : floor_value;
  if (value < BVR_DT_HARD_FLOOR) value = BVR_DT_HARD_FLOOR;
  if (value > BVR_DT_MAX) value = BVR_DT_MAX;
  return value;
endfunction

task automatic share_read_field(logic [11:0] addr, int lsb, int width, output int value);
  logic [31:0] data;
  apb_read(addr, data);
  value = int'((data >> lsb) & ((32'd1 << width) - 1));
endtask

// Until every added phase has ended its first high-side pulse
task automatic share_wait_pulses(string name);
  longint limit;
  bit     done;
  limit = cycle_count + longint'(SHARE_PULSE_LIMIT) * BVR_PERIOD_CYCLES;
  done  = 1'b0;
  while (!done) begin
    @(negedge clk);
    done = 1'b1;
    for (int p = 0; p < 6; p++) if (share_added[p] && !share_measured[p]) done = 1'b0;
    if (!done && cycle_count > limit) begin
      for (int p = 0; p < 6; p++)
        if (share_added[p] && !share_measured[p])
          tb_check(1'b0, $sformatf("%s: phase %0d ended no high-side pulse within %0d periods",
                                   name, p, SHARE_PULSE_LIMIT));
      tb_fail($sformatf("%s: first pulses incomplete", name));
    end
  end
  share_on = 1'b0;
endtask

// The pulse measured must be the first after the phase was switched on
task automatic share_check_order(int phase, string name);
  tb_check(share_add_cycle[phase] >= 0 && share_rise_cycle[phase] > share_add_cycle[phase],
           $sformatf("%s: phase %0d pulse at cycle %0d, switched on at cycle %0d", name, phase,
                     share_rise_cycle[phase], share_add_cycle[phase]));
endtask

// -----------------------------------------------------------------------------
// Added by a FORCE_N write
// -----------------------------------------------------------------------------
// Rail A runs two phases with every phase current read as 10 A, so IRAIL is
// 200, and every error sample reads 0. FORCE_N is then cleared at count 100,
// and every other phase of the rail starts from the boundary after the one at
// which the write goes live. The sharing loop of that boundary still runs over
// phases 0 and 1 only, so an added phase's first pulse carries trim 0 and
// lasts exactly DUTY ticks.
task automatic run_share_added_phase(string name);
  logic [31:0] data;
  bit   [5:0]  added;
  int          full;
  int          irail;
  int          duty_before;
  int          duty_held;
  int          duty_after;
  int          expected[6];
  string       widths;

  full  = share_rail_a_phases();
  added = 6'((1 << full) - 1) & ~6'b11;
  share_start();
  apb_read(BVR_REG_SHARE, data);
  tb_check(data == SHARE_RESET, $sformatf("%s: SHARE reads 0x%08h", name, data));

  // Two phases at 10 A each
  share_hold_converters(SHARE_CODE);
  apb_write(rail_reg(0, BVR_RREG_SHED), SHARE_SHED_TWO);
  share_wait_active(0, 2, name);
  wait_periods(SHARE_SHED_SETTLE);
  share_level_history(0);
  wait_periods(SHARE_LEVEL_PERIODS);

  share_read_field(rail_reg(0, BVR_RREG_IRAIL), BVR_IRAIL_LSB, BVR_IRAIL_W, irail);
  tb_check(irail == 2 * SHARE_CODE,
           $sformatf("%s: IRAIL reads %0d with two phases, expected %0d", name, irail,
                     2 * SHARE_CODE));
  share_read_field(rail_reg(0, BVR_RREG_DUTY), BVR_DUTY_CMD_LSB, BVR_DUTY_W, duty_before);
  for (int p = 0; p < 6; p++) if (added[p]) share_expected(p, duty_before, 0, expected[p]);
  wait_periods(SHARE_LEVEL_PERIODS);
  share_read_field(rail_reg(0, BVR_RREG_DUTY), BVR_DUTY_CMD_LSB, BVR_DUTY_W, duty_held);
  tb_check(duty_held == duty_before,
           $sformatf("%s: DUTY moved from %0d to %0d before the add", name, duty_before,
                     duty_held));

  // Add at count 100
  share_arm(added, name);
  share_write_at(SHARE_WRITE_CNT, rail_reg(0, BVR_RREG_SHED), SHARE_SHED_ALL);
  share_wait_active(0, full, name);
  share_wait_pulses(name);
  share_read_field(rail_reg(0, BVR_RREG_DUTY), BVR_DUTY_CMD_LSB, BVR_DUTY_W, duty_after);
  tb_check(duty_after == duty_before,
           $sformatf("%s: DUTY moved from %0d to %0d across the add", name, duty_before,
                     duty_after));

  // First pulses
  widths = "";
  for (int p = 0; p < 6; p++) begin
    if (!added[p]) continue;
    share_check_order(p, name);
    widths = {widths, $sformatf(", phase %0d %0d", p, share_width[p])};
    tb_check(share_width[p] == expected[p],
             $sformatf("%s: first pulse of added phase %0d lasts %0d ticks, expected %0d (DUTY %0d, trim 0)",
                       name, p, share_width[p], expected[p], duty_before));
  end
  $display("RESULT %s: IRAIL %0d, DUTY %0d before and %0d after the add, first pulses in ticks%s",
           name, irail, duty_before, duty_after, widths);
  for (int r = 0; r < RAILS; r++) check_no_fault(r, name);
endtask

task automatic test_share_added_phase();
  run_share_added_phase("share_added_phase");
endtask

task automatic test_share_added_phase_a();
  run_share_added_phase("share_added_phase_a");
endtask

// -----------------------------------------------------------------------------
// Added when the error leaves ERR_BAND
// -----------------------------------------------------------------------------
// AUTO holds two phases read at 30 A each (IRAIL 600) with ADD_THR at its
// largest, and one error sample of -4 codes against an ERR_BAND of 2 adds
// every phase at once. The duty moves with that sample and the ones after it,
// so the duty of each first pulse is the reference model's duty in the
// pulse's latch cycle (Interface Specification, section 4.2), and the
// expected width is that duty with trim 0, clamped as in section 4.1.
task automatic run_share_added_band(string name);
  logic [31:0] data;
  bit   [5:0]  added;
  int          irail;
  int          expected;
  string       widths;

  if (!u_dut.u_comp_ref.enabled) tb_fail($sformatf("%s needs +COMP_REF", name));
  added = 6'b111100;
  share_start();
  apb_read(BVR_REG_SHARE, data);
  tb_check(data == SHARE_RESET, $sformatf("%s: SHARE reads 0x%08h", name, data));

  // Two phases under AUTO at 30 A each
  share_hold_converters(SHARE_CODE_HIGH);
  apb_read(rail_reg(0, BVR_RREG_SHED_THR), data);
  data[BVR_SHED_ADD_THR_LSB+:BVR_SHED_THR_W] = BVR_SHED_THR_W'(SHARE_ADD_THR);
  apb_write(rail_reg(0, BVR_RREG_SHED_THR), data);
  apb_write(rail_reg(0, BVR_RREG_ERR_BAND), 32'(SHARE_ERR_BAND));
  apb_write(rail_reg(0, BVR_RREG_SHED), SHARE_SHED_AUTO | 32'd2);
  share_wait_active(0, 2, name);
  wait_periods(SHARE_SHED_SETTLE);
  apb_write(rail_reg(0, BVR_RREG_SHED), SHARE_SHED_AUTO);
  for (int i = 0; i < SHARE_HOLD_PERIODS; i++) begin
    wait_periods(1);
    tb_check(int'(u_dut.bvr_seq_nactive[2:0]) == 2,
             $sformatf("%s: AUTO moved to %0d phases with the error in band", name,
                       u_dut.bvr_seq_nactive[2:0]));
  end
  share_read_field(rail_reg(0, BVR_RREG_IRAIL), BVR_IRAIL_LSB, BVR_IRAIL_W, irail);
  tb_check(irail == 2 * SHARE_CODE_HIGH,
           $sformatf("%s: IRAIL reads %0d with two phases, expected %0d", name, irail,
                     2 * SHARE_CODE_HIGH));

  // One sample out of band
  share_arm(added, name);
  u_err_adc.force_code(0, SHARE_ERR_OUT, 1);
  share_wait_active(0, 6, name);
  share_wait_pulses(name);

  // First pulses against the model's duty
  widths = "";
  for (int p = 0; p < 6; p++) begin
    if (!added[p]) continue;
    share_check_order(p, name);
    if (!share_pulse_known[p]) begin
      tb_check(1'b0, $sformatf("%s: no model duty for the first pulse of phase %0d", name, p));
      continue;
    end
    share_expected(p, share_pulse_duty[p], 0, expected);
    widths = {widths, $sformatf(", phase %0d %0d for duty %0d", p, share_width[p],
                                share_pulse_duty[p])};
    tb_check(share_width[p] == expected,
             $sformatf("%s: first pulse of added phase %0d lasts %0d ticks, expected %0d (duty %0d, trim 0)",
                       name, p, share_width[p], expected, share_pulse_duty[p]));
  end
  $display("RESULT %s: IRAIL %0d, first pulses in ticks%s", name, irail, widths);
  check_no_fault(0, name);
endtask

task automatic test_share_added_band();
  run_share_added_band("share_added_band");
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
if (RAILS == 1) begin : g_share_add_6p_tests
  `BVR_TEST(share_added_phase)
  `BVR_TEST(share_added_band)
end

if (RAILS == 2) begin : g_share_add_4p2_tests
  `BVR_TEST(share_added_phase_a)
end
