// =============================================================================
// tests_prot.svh : protection, reset and register tests
// =============================================================================

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
localparam int  PROT_MV          = 600;
localparam int  PROT_OC_LIMIT_DA = 400;
localparam real PROT_PEAK_MARGIN = 1.2;
localparam int  PROT_OV_CODE     = 60;
localparam int  PROT_UV_CODE     = -60;
localparam int  PROT_FROZEN_CODE = -3;
localparam int  PROT_PH_OFF      = 0;
localparam int  PROT_PH_LS_ON    = 1;
localparam int  PROT_PH_DEAD_LH  = 2;
localparam int  PROT_PH_HS_ON    = 3;
localparam int  PROT_PH_DEAD_HL  = 4;
localparam longint PROT_PERIOD   = 320;

// -----------------------------------------------------------------------------
// Gate monitor
// -----------------------------------------------------------------------------
// Edges are stamped in ticks the same way as in the bound checkers, 32 x the
// sample that first shows the new level plus its fine code.
logic   [5:0] prot_hs_q;
logic   [5:0] prot_ls_q;
int           prot_last_edge   [6];
int           prot_state_prev  [6];
longint       prot_ls_fall_tick[6];
longint       prot_hs_fall_tick[6];
longint       prot_ls_fall_cyc [6];
longint       prot_hs_rise_cyc [6];
longint       prot_hs_fall_cyc [6];
longint       prot_ls_rise_cyc [6];
longint       prot_dt_lh_seen  [6][$];
longint       prot_dt_hl_seen  [6][$];
longint       prot_dt_lh_cyc   [6][$];
longint       prot_dt_hl_cyc   [6][$];
bit           prot_record;
bit           prot_track_peak;
real          prot_peak_il;
int           prot_peak_phase;

initial begin
  prot_record     = 1'b0;
  prot_track_peak = 1'b0;
end

function automatic int prot_classify(logic hs, logic ls, int last_edge);
  if (ls) return PROT_PH_LS_ON;
  if (hs) return PROT_PH_HS_ON;
  if (last_edge == 1) return PROT_PH_DEAD_LH;
  if (last_edge == 3) return PROT_PH_DEAD_HL;
  return PROT_PH_OFF;
endfunction

function automatic string prot_state_name(int state);
  case (state)
    PROT_PH_LS_ON:   return "LS_ON";
    PROT_PH_DEAD_LH: return "DEAD_LH";
    PROT_PH_HS_ON:   return "HS_ON";
    PROT_PH_DEAD_HL: return "DEAD_HL";
    default:         return "OFF";
  endcase
endfunction

always @(posedge clk) begin
  for (int p = 0; p < 6; p++) begin
    logic   hs;
    logic   ls;
    longint now_hs;
    longint now_ls;

    hs     = bvr_gate_hs_o[p];
    ls     = bvr_gate_ls_o[p];
    now_hs = 32 * cycle_count + longint'(bvr_fine_hs_o[p*5+:5]);
    now_ls = 32 * cycle_count + longint'(bvr_fine_ls_o[p*5+:5]);
    prot_state_prev[p] = prot_classify(prot_hs_q[p], prot_ls_q[p], prot_last_edge[p]);

    if (!rst_n) begin
      prot_last_edge[p] = 0;
    end else begin
      if (prot_ls_q[p] && !ls) begin
        prot_last_edge[p]    = 1;
        prot_ls_fall_tick[p] = now_ls;
        prot_ls_fall_cyc[p]  = cycle_count;
      end
      if (!prot_hs_q[p] && hs) begin
        prot_last_edge[p]   = 2;
        prot_hs_rise_cyc[p] = cycle_count;
        if (prot_record && prot_last_edge_was_ls_fall(p)) begin
          prot_dt_lh_seen[p].push_back(now_hs - prot_ls_fall_tick[p]);
          prot_dt_lh_cyc[p].push_back(cycle_count);
        end
      end
      if (prot_hs_q[p] && !hs) begin
        prot_last_edge[p]    = 3;
        prot_hs_fall_tick[p] = now_hs;
        prot_hs_fall_cyc[p]  = cycle_count;
      end
      if (!prot_ls_q[p] && ls) begin
        if (prot_record && prot_last_edge[p] == 3) begin
          prot_dt_hl_seen[p].push_back(now_ls - prot_hs_fall_tick[p]);
          prot_dt_hl_cyc[p].push_back(cycle_count);
        end
        prot_last_edge[p]   = 4;
        prot_ls_rise_cyc[p] = cycle_count;
      end
    end

    if (prot_track_peak && u_plant.il[p] > prot_peak_il) begin
      prot_peak_il    = u_plant.il[p];
      prot_peak_phase = p;
    end
  end
  prot_hs_q <= bvr_gate_hs_o;
  prot_ls_q <= bvr_gate_ls_o;
end

// Rail state trace
logic [RAILS*2-1:0] prot_state_q;
bit                 prot_trace;
initial prot_trace = $test$plusargs("PROT_TRACE");

always @(posedge clk) begin
  if (prot_trace && u_dut.bvr_seq_state !== prot_state_q)
    $display("[%0d] rail state %b vset %0d fault0 %b", cycle_count, u_dut.bvr_seq_state,
             bvr_vset_code_o[9:0], u_dut.bvr_seq_fault[BVR_FAULTS-1:0]);
  prot_state_q <= u_dut.bvr_seq_state;
end

// The LS-off stamp is fresh when it is newer than the last HS-off stamp.
function automatic bit prot_last_edge_was_ls_fall(int p);
  return prot_ls_fall_tick[p] > prot_hs_fall_tick[p];
endfunction

task automatic prot_clear_record();
  for (int p = 0; p < 6; p++) begin
    prot_dt_lh_seen[p].delete();
    prot_dt_hl_seen[p].delete();
    prot_dt_lh_cyc[p].delete();
    prot_dt_hl_cyc[p].delete();
  end
endtask

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
function automatic int prot_first_phase(int rail);
  return (RAILS == 2 && rail == 1) ? 4 : 0;
endfunction

function automatic int prot_phases(int rail);
  if (RAILS == 1) return 6;
  return (rail == 1) ? 2 : 4;
endfunction

function automatic logic [5:0] prot_rail_mask(int rail);
  logic [5:0] mask;
  mask = '0;
  for (int p = prot_first_phase(rail); p < prot_first_phase(rail) + prot_phases(rail); p++)
    mask[p] = 1'b1;
  return mask;
endfunction

function automatic logic [31:0] prot_build_value();
  if (RAILS == 1) return 32'h0000_0616;
  return 32'h0000_2426;
endfunction

task automatic prot_read(input logic [11:0] addr, output logic [31:0] data);
  apb_read(addr, data);
endtask

task automatic prot_expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what);
  logic [31:0] data;
  apb_read(addr, data);
  tb_check(data === value, $sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", what, addr, data, value));
endtask

task automatic prot_wait_boundary();
  @(posedge clk);
  while (u_dut.bvr_dpwm_period !== 1'b1) @(posedge clk);
endtask

task automatic prot_wait_state(int rail, logic [1:0] state, int periods, string what);
  longint limit;
  limit = cycle_count + longint'(periods) * BVR_PERIOD_CYCLES;
  while (rail_state(rail) != state) begin
    if (cycle_count > limit)
      tb_fail($sformatf("%s: rail %0d in state %0d, not %0d, after %0d periods", what, rail,
                        rail_state(rail), state, periods));
    @(posedge clk);
  end
endtask

// Enable a rail without waiting for regulation
task automatic prot_enable_rail(int rail, int mv);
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

task automatic prot_start(int rail);
  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  start_rail(rail, PROT_MV);
  wait_periods(8);
endtask

// Gates of the rail after a fault: all-off or crowbar, held for four periods
task automatic prot_check_fault_gates(int rail, bit crowbar, string what);
  logic [5:0] mask;
  int         bad_cycles;
  mask = prot_rail_mask(rail);

  // Crowbar HS_ON runs through DEAD_HL first, at most 205 ticks
  wait_cycles(crowbar ? 12 : 2);
  bad_cycles = 0;
  repeat (4 * BVR_PERIOD_CYCLES) begin
    @(posedge clk);
    if ((bvr_gate_hs_o & mask) != '0) bad_cycles++;
    if (crowbar && (bvr_gate_ls_o & mask) != mask) bad_cycles++;
    if (!crowbar && (bvr_gate_ls_o & mask) != '0) bad_cycles++;
  end
  tb_check(bad_cycles == 0, $sformatf("%s: %0d cycles with gates not %s after the fault", what,
                                      bad_cycles, crowbar ? "LS on" : "all off"));
endtask

// Wait for the fault, check gates, cause, IRQ status and line
task automatic prot_expect_fault(int rail, int cause, bit crowbar, int periods, string what);
  logic [31:0] data;
  logic [11:0] fault_reg;

  fault_reg = (rail == 1) ? BVR_REG_FAULT1 : BVR_REG_FAULT0;
  prot_wait_state(rail, BVR_RAIL_FAULT, periods, what);
  prot_check_fault_gates(rail, crowbar, what);

  apb_read(fault_reg, data);
  tb_check(data[cause] === 1'b1, $sformatf("%s: FAULT%0d reads 0x%02h, cause bit %0d clear", what,
                                          rail, data, cause));
  tb_check((data & ~(32'd1 << cause)) == 32'd0, $sformatf("%s: FAULT%0d has extra causes 0x%02h",
                                                         what, rail, data));
  apb_read(BVR_REG_IRQ_STATUS, data);
  tb_check(data[rail] === 1'b1, $sformatf("%s: IRQ_STATUS.FAULT%0d not set", what, rail));
  tb_check(bvr_irq_o === 1'b1, $sformatf("%s: IRQ line low with FAULT%0d enabled", what, rail));
endtask

// Clear the cause and check the restart through soft start
task automatic prot_restart(int rail, int cause, string what);
  logic [31:0] data;
  logic [11:0] fault_reg;

  fault_reg = (rail == 1) ? BVR_REG_FAULT1 : BVR_REG_FAULT0;
  wait_periods(2);
  tb_check(rail_state(rail) == BVR_RAIL_FAULT, $sformatf("%s: rail left FAULT before the clear", what));

  // The output is discharged because these tests check the restart from an
  // empty output. Restarts into a charged output are covered by restart_800,
  // restart_1000, precharge_500_800 and precharge_1000_600.
  discharge_output(rail);
  if ($test$plusargs("COEF_TB")) program_comp_default(rail, 1'b1);

  // Writing zero clears nothing
  apb_write(fault_reg, 32'd0);
  apb_read(fault_reg, data);
  tb_check(data[cause] === 1'b1, $sformatf("%s: writing zero cleared the fault", what));

  apb_write(fault_reg, 32'd1 << cause);
  apb_read(fault_reg, data);
  tb_check(data == 32'd0, $sformatf("%s: FAULT%0d reads 0x%02h after write-one-to-clear", what,
                                    rail, data));
  apb_write(BVR_REG_IRQ_STATUS, 32'd1 << rail);
  apb_read(BVR_REG_IRQ_STATUS, data);
  tb_check(data[rail] == 1'b0, $sformatf("%s: IRQ_STATUS.FAULT%0d not cleared", what, rail));

  prot_wait_state(rail, BVR_RAIL_SOFT_START, 20, what);
  prot_wait_state(rail, BVR_RAIL_REGULATE, PROT_MV + 200, what);
  if ($test$plusargs("COEF_TB")) program_comp_default(rail, 1'b0);
endtask

task automatic discharge_output(int rail);
  longint limit;
  limit = cycle_count + 400 * PROT_PERIOD;
  set_load(rail, 20.0);
  while (u_plant.vout[rail] > 0.01 && cycle_count < limit) @(posedge clk);
  set_load(rail, 0.0);
  tb_check(u_plant.vout[rail] <= 0.01, $sformatf("rail %0d output still at %0.3f V", rail,
                                                u_plant.vout[rail]));
endtask

// -----------------------------------------------------------------------------
// Faults of the fault table
// -----------------------------------------------------------------------------
task automatic test_fault_oc_persist();
  prot_start(0);
  wait_cycles($urandom_range(0, BVR_PERIOD_CYCLES - 1));
  u_iph_adc.force_code(2, PROT_OC_LIMIT_DA + 60, 1000);
  prot_expect_fault(0, BVR_FLT_OC, 1'b0, 4 * int'(BVR_RST_OC_PERSIST), "persistent OC");
  u_iph_adc.force_code(2, 0, 0);
  prot_restart(0, BVR_FLT_OC, "persistent OC");
endtask

task automatic test_fault_ov();
  prot_start(0);
  wait_cycles($urandom_range(0, BVR_PERIOD_CYCLES - 1));
  u_err_adc.force_code(0, PROT_OV_CODE, 1000);
  prot_expect_fault(0, BVR_FLT_OV, 1'b1, 4, "OV");
  u_err_adc.force_code(0, 0, 0);
  prot_restart(0, BVR_FLT_OV, "OV");
endtask

task automatic test_fault_uv();
  prot_start(0);
  wait_cycles($urandom_range(0, BVR_PERIOD_CYCLES - 1));
  u_err_adc.force_code(0, PROT_UV_CODE, 1000);
  prot_expect_fault(0, BVR_FLT_UV, 1'b0, 8, "UV");
  u_err_adc.force_code(0, 0, 0);
  prot_restart(0, BVR_FLT_UV, "UV");
endtask

task automatic test_fault_stage();
  prot_start(0);
  wait_cycles($urandom_range(0, BVR_PERIOD_CYCLES - 1));
  inj_stage_fault[3] = 1'b1;
  wait_cycles(6);
  inj_stage_fault[3] = 1'b0;
  prot_expect_fault(0, BVR_FLT_STAGE, 1'b0, 1, "stage fault");
  prot_restart(0, BVR_FLT_STAGE, "stage fault");
endtask

task automatic test_fault_err_stale();
  prot_start(0);
  wait_cycles($urandom_range(0, BVR_PERIOD_CYCLES - 1));
  u_err_adc.no_answer[0] = 1'b1;
  prot_expect_fault(0, BVR_FLT_ERR_STALE, 1'b0, 2, "error ADC stale");
  u_err_adc.no_answer[0] = 1'b0;
  prot_restart(0, BVR_FLT_ERR_STALE, "error ADC stale");
endtask

// The converter keeps answering with one nonzero code. The rail must shut
// down after FROZEN samples, not before.
task automatic test_fault_err_frozen();
  longint start;
  real    peak;
  prot_start(0);
  u_err_adc.stuck_code[0] = PROT_FROZEN_CODE;
  u_err_adc.stuck_en[0]   = 1'b1;

  // The loop pushes the duty while the code stays put, and the rail must shut
  // down before the output has moved far from the set point.
  start = cycle_count;
  peak  = u_plant.vout[0];
  while (rail_state(0) != BVR_RAIL_FAULT) begin
    @(posedge clk);
    if (u_plant.vout[0] > peak) peak = u_plant.vout[0];
    if (cycle_count - start > 2000 * PROT_PERIOD) tb_fail("frozen error code never shut the rail down");
  end
  $display("fault_err_frozen: shut down after %0d cycles, output peak %0.4f V",
           cycle_count - start, peak);
  tb_check(peak < real'(PROT_MV) / 1000.0 + 0.2,
           $sformatf("output reached %0.3f V before the frozen fault", peak));
  prot_check_fault_gates(0, 1'b0, "error ADC frozen");
  prot_expect_reg(BVR_REG_FAULT0, 32'd1 << BVR_FLT_ERR_FROZEN, "FAULT0 after frozen code");
  u_err_adc.stuck_en[0] = 1'b0;
  prot_restart(0, BVR_FLT_ERR_FROZEN, "error ADC frozen");
endtask

// -----------------------------------------------------------------------------
// OV crowbar at each gate state of a phase
// -----------------------------------------------------------------------------
// The first forced sample pulls the duty down to UMIN, and the loop moves the
// duty by several cycles between slots. ERR_ADV and the first latency are set
// two periods ahead, and the codes are forced in the first slot whose predicted
// edges put the crowbar inside the target state.
localparam int     PROT_LAT_MIN      = 2;
localparam int     PROT_LAT_MAX      = 16;
localparam int     PROT_ADV_SPAN     = 54;
localparam longint PROT_MARGIN_MIN   = 2;
localparam longint PROT_MARGIN_WIDE  = 4;
localparam longint PROT_MARGIN_FIRST = 16;
localparam longint PROT_DELAY_GUESS  = 6;
localparam longint PROT_SLOT_PERIODS = 16;
localparam longint PROT_TICKS        = 32;
localparam longint PROT_HARD_FLOOR   = 10;
localparam longint PROT_DT_MAX       = 205;

function automatic longint prot_mod(longint value);
  return ((value % PROT_PERIOD) + PROT_PERIOD) % PROT_PERIOD;
endfunction

function automatic longint prot_min(longint a, longint b);
  return (a < b) ? a : b;
endfunction

// Windows are in cycles after LS off. The lead runs from latch to LS off and
// the duty lag from an error request to its duty update.
task automatic prot_phase_windows(output longint start_mod[6], output longint start_fine[6],
                                  output longint hs_on_rel[6], output longint hs_off_rel[6],
                                  output longint ls_on_rel[6], output longint lead[6],
                                  output longint req_mod[$], output longint duty_lag);
  longint t0;
  longint last_req;
  longint latch_mod[6];

  req_mod.delete();
  duty_lag = -1;
  last_req = -1;
  for (int p = 0; p < 6; p++) latch_mod[p] = -1;

  prot_wait_boundary();
  t0 = cycle_count;
  repeat (BVR_PERIOD_CYCLES) begin
    @(posedge clk);
    if (bvr_err_req_o[0]) begin
      req_mod.push_back((cycle_count - t0) % PROT_PERIOD);
      last_req = cycle_count;
    end
    if (u_dut.bvr_comp_duty_vld[0] && last_req >= 0 && duty_lag < 0) duty_lag = cycle_count - last_req;
    for (int p = 0; p < 6; p++)
      if (u_dut.bvr_dpwm_latch[p]) latch_mod[p] = (cycle_count - t0) % PROT_PERIOD;
  end
  repeat (BVR_PERIOD_CYCLES) @(posedge clk);

  for (int p = 0; p < 6; p++) begin
    start_mod[p]  = prot_mod(prot_ls_fall_cyc[p] - t0);
    start_fine[p] = prot_ls_fall_tick[p] - PROT_TICKS * prot_ls_fall_cyc[p];
    hs_on_rel[p]  = prot_mod(prot_hs_rise_cyc[p] - prot_ls_fall_cyc[p]);
    hs_off_rel[p] = prot_mod(prot_hs_fall_cyc[p] - prot_ls_fall_cyc[p]);
    ls_on_rel[p]  = prot_mod(prot_ls_rise_cyc[p] - prot_ls_fall_cyc[p]);
    lead[p]       = prot_mod(start_mod[p] - latch_mod[p]);
    tb_check(latch_mod[p] >= 0, $sformatf("phase %0d never latched in a period", p));
  end
  tb_check(duty_lag > 0, "no duty update seen after an error request");
endtask

// Depth of cycle `at` inside the target state of one phase, -1 when outside,
// from the windows measured at the base settings. A cycle latched after the
// first duty update is taken to run at UMIN.
function automatic longint prot_state_margin(int target, longint at, longint start, longint lead,
                                             longint hs_on, longint hs_off, longint ls_on,
                                             longint update, longint umin_cycles);
  longint rel;
  longint latch;
  longint pulse_end;
  longint dead_end;
  longint low;
  longint high;

  rel       = prot_mod(at - start);
  latch     = at - rel - lead;
  pulse_end = hs_off;
  dead_end  = ls_on;
  if (latch > update - 2 && latch < update + 1) return -1;
  if (latch >= update + 1) begin
    pulse_end = hs_on + umin_cycles;
    dead_end  = pulse_end + ls_on - hs_off;
  end

  case (target)
    PROT_PH_DEAD_LH: begin
      low  = 0;
      high = hs_on;
    end
    PROT_PH_HS_ON: begin
      low  = hs_on;
      high = pulse_end;
    end
    PROT_PH_DEAD_HL: begin
      low  = pulse_end;
      high = dead_end;
    end
    default: begin
      low  = dead_end;
      high = PROT_PERIOD;
    end
  endcase

  if (rel < low || rel >= high) return -1;
  return prot_min(rel - low, high - 1 - rel);
endfunction

// Depth from the predicted tick edges of one cycle
function automatic longint prot_cycle_margin(int target, longint at, longint start_tick,
                                             longint dt_lh, longint duty, longint dt_hl);
  longint ls_off;
  longint hs_on;
  longint hs_off;
  longint ls_on;
  longint low;
  longint high;

  ls_off = start_tick / PROT_TICKS;
  hs_on  = (start_tick + dt_lh) / PROT_TICKS;
  hs_off = (start_tick + dt_lh + duty) / PROT_TICKS;
  ls_on  = (start_tick + dt_lh + duty + dt_hl) / PROT_TICKS;

  case (target)
    PROT_PH_DEAD_LH: begin
      low  = ls_off;
      high = hs_on;
    end
    PROT_PH_HS_ON: begin
      low  = hs_on;
      high = hs_off;
    end
    PROT_PH_DEAD_HL: begin
      low  = hs_off;
      high = ls_on;
    end
    default: begin
      low  = ls_on;
      high = ls_off + PROT_PERIOD;
    end
  endcase

  if (at < low || at >= high) return -1;
  return prot_min(at - low, high - 1 - at);
endfunction

function automatic longint prot_dead_time(longint value);
  if (value < PROT_HARD_FLOOR) return PROT_HARD_FLOOR;
  if (value > PROT_DT_MAX) return PROT_DT_MAX;
  return value;
endfunction

function automatic longint prot_cycle_duty(longint duty, longint trim, longint dt_lh, longint dt_hl,
                                           longint min_pulse);
  longint d_min;
  longint d_max;
  longint value;

  d_min = PROT_TICKS + min_pulse;
  d_max = 10240 - dt_lh - dt_hl - d_min;
  value = duty + trim;
  if (value < d_min) return d_min;
  if (value > d_max) return d_max;
  return value;
endfunction

task automatic test_fault_ov_states();
  bit          covered[5];
  bit          calibrated;
  longint      delay;
  longint      start_mod[6];
  longint      start_fine[6];
  longint      hs_on_rel[6];
  longint      hs_off_rel[6];
  longint      ls_on_rel[6];
  longint      lead[6];
  longint      req_mod[$];
  longint      duty_lag;
  logic [31:0] pwm_cfg;
  logic [31:0] clamp_cfg;
  int          base_adv;
  int          base_lat;
  longint      min_pulse;
  longint      umin;

  prot_start(0);
  for (int s = 0; s < 5; s++) covered[s] = 1'b0;
  calibrated = 1'b0;
  delay      = PROT_DELAY_GUESS;
  apb_read(BVR_REG_PWM_CFG, pwm_cfg);
  apb_read(BVR_REG_COMP_CLAMP, clamp_cfg);
  base_adv  = int'(pwm_cfg[15:8]);
  min_pulse = longint'(pwm_cfg[7:0]);
  umin      = longint'(clamp_cfg[13:0]);
  base_lat  = u_err_adc.latency[0];

  for (int iter = 0; iter < 24; iter++) begin
    int     target;
    longint cap;
    longint need;
    longint best;
    int     pick_step;
    int     pick_lat1;
    int     plan_phase;
    int     plan_lat2;
    longint plan_margin;
    longint t_b;
    longint req_pos[6];
    longint req_gap[6];
    longint r1;
    longint r2;
    longint update1;
    longint latch_cyc[6];
    longint latch_duty[6];
    bit     committed;
    longint c_first;
    longint c_req;
    longint c_fault;
    int     seen_state[6];
    int     reqs;

    if (covered[PROT_PH_LS_ON] && covered[PROT_PH_DEAD_LH] &&
        covered[PROT_PH_HS_ON] && covered[PROT_PH_DEAD_HL]) break;

    // LS_ON is wide enough to absorb a wrong delay, so it goes first
    target = !calibrated               ? PROT_PH_LS_ON :
             !covered[PROT_PH_DEAD_LH] ? PROT_PH_DEAD_LH :
             !covered[PROT_PH_DEAD_HL] ? PROT_PH_DEAD_HL :
             !covered[PROT_PH_HS_ON]   ? PROT_PH_HS_ON : PROT_PH_LS_ON;
    cap    = (target == PROT_PH_LS_ON) ? 2 * PROT_MARGIN_FIRST : PROT_MARGIN_WIDE;
    need   = !calibrated ? PROT_MARGIN_FIRST :
             (target == PROT_PH_HS_ON || target == PROT_PH_LS_ON) ? PROT_MARGIN_WIDE :
             PROT_MARGIN_MIN;

    // Measure at the base settings
    prot_phase_windows(start_mod, start_fine, hs_on_rel, hs_off_rel, ls_on_rel, lead, req_mod,
                       duty_lag);
    tb_check(req_mod.size() == 6, $sformatf("%0d error requests in a period", req_mod.size()));

    // Advance and first latency
    best = -1;
    for (int adv_step = 0; adv_step < PROT_ADV_SPAN && best < cap; adv_step++)
      for (int lat1 = PROT_LAT_MAX; lat1 >= PROT_LAT_MIN && best < cap; lat1--)
        for (int lat2 = PROT_LAT_MAX; lat2 >= PROT_LAT_MIN && best < cap; lat2--)
          for (int r = 0; r < req_mod.size() && best < cap; r++)
            for (int p = 0; p < 6 && best < cap; p++) begin
              longint first;
              longint gap;
              longint at;
              longint margin;

              first   = req_mod[r] - longint'(adv_step);
              gap     = prot_mod(req_mod[(r + 1) % req_mod.size()] - req_mod[r]);
              update1 = first + longint'(lat1) + duty_lag - longint'(base_lat);
              at      = first + gap + longint'(lat2) + delay - 1;
              margin  = prot_state_margin(target, at, start_mod[p], lead[p], hs_on_rel[p],
                                          hs_off_rel[p], ls_on_rel[p], update1,
                                          umin / PROT_TICKS);
              if (margin > best) begin
                best      = margin;
                pick_step = adv_step;
                pick_lat1 = lat1;
              end
            end
    if (best < PROT_MARGIN_MIN)
      tb_fail($sformatf("no advance puts the crowbar inside %s", prot_state_name(target)));

    pwm_cfg[15:8] = 8'(base_adv + pick_step);
    apb_write(BVR_REG_PWM_CFG, pwm_cfg);
    u_err_adc.latency[0] = pick_lat1;
    wait_periods(2);

    // Injection slot
    for (int r = 0; r < req_mod.size(); r++) begin
      req_pos[r] = prot_mod(req_mod[r] - longint'(pick_step));
      req_gap[r] = prot_mod(req_mod[(r + 1) % req_mod.size()] - req_mod[r]);
    end
    for (int p = 0; p < 6; p++) latch_cyc[p] = -1;
    prot_wait_boundary();
    t_b       = cycle_count;
    committed = 1'b0;
    c_first   = -1;
    c_req     = -1;
    r1        = -1;
    r2        = -1;
    while (c_req < 0) begin
      bit     slot;
      longint gap;
      longint now;

      @(posedge clk);
      now = cycle_count;
      for (int p = 0; p < 6; p++)
        if (u_dut.bvr_dpwm_latch[p]) begin
          latch_cyc[p]  = now;
          latch_duty[p] = prot_cycle_duty(longint'(u_dut.bvr_comp_duty[13:0]),
                                          longint'($signed(u_dut.bvr_prot_trim[p*10+:10])),
                                          prot_dead_time(longint'(u_dut.bvr_opt_dt_lh[p*8+:8])),
                                          prot_dead_time(longint'(u_dut.bvr_opt_dt_hl[p*8+:8])),
                                          min_pulse);
        end

      slot = 1'b0;
      gap  = 0;
      for (int r = 0; r < req_mod.size(); r++)
        if (prot_mod(now + 2 - t_b) == req_pos[r]) begin
          slot = 1'b1;
          gap  = req_gap[r];
        end

      // The converter takes its latency at the request, so the choice is made
      // two cycles ahead. It is made again before the second request, once the
      // first update has been latched.
      if ((slot && !committed && now >= t_b + PROT_PERIOD) || (committed && now == r2 - 2)) begin
        longint first;
        longint second;

        first   = committed ? r1 : now + 2;
        second  = committed ? r2 : now + 2 + gap;
        update1 = first + longint'(pick_lat1) + duty_lag - longint'(base_lat);
        best    = -1;
        for (int p = 0; p < 6; p++)
          for (int lat2 = PROT_LAT_MAX; lat2 >= PROT_LAT_MIN; lat2--) begin
            longint at;
            longint start;
            longint latch;
            longint dt_lh;
            longint dt_hl;
            longint duty;
            longint margin;

            if (committed && p != plan_phase) continue;
            at    = second + longint'(lat2) + delay - 1;
            start = at - prot_mod(at - t_b - start_mod[p]);
            latch = start - lead[p];
            dt_lh = prot_dead_time(longint'(u_dut.bvr_opt_dt_lh[p*8+:8]));
            dt_hl = prot_dead_time(longint'(u_dut.bvr_opt_dt_hl[p*8+:8]));
            duty  = prot_cycle_duty(longint'(u_dut.bvr_comp_duty[13:0]),
                                    longint'($signed(u_dut.bvr_prot_trim[p*10+:10])), dt_lh,
                                    dt_hl, min_pulse);
            if (latch <= now) begin
              duty = (latch_cyc[p] == latch) ? latch_duty[p] : -1;
            end else if (now < update1 + 1 && latch >= update1 + 1) begin
              duty = prot_cycle_duty(umin, longint'($signed(u_dut.bvr_prot_trim[p*10+:10])),
                                     dt_lh, dt_hl, min_pulse);
            end else if (now < update1 + 1 && latch > update1 - 2) begin
              duty = -1;
            end
            margin = (duty < 0) ? -1 :
                     prot_cycle_margin(target, at, PROT_TICKS * start + start_fine[p], dt_lh,
                                       duty, dt_hl);
            if (margin > best) begin
              best      = margin;
              plan_lat2 = lat2;
              if (!committed) plan_phase = p;
            end
          end

        if (!committed && best >= need) begin
          u_err_adc.force_code(0, PROT_OV_CODE, 2);
          committed   = 1'b1;
          r1          = first;
          r2          = second;
          plan_margin = best;
        end else if (committed) begin
          u_err_adc.latency[0] = plan_lat2;
          plan_margin          = best;
        end
      end

      if (committed && bvr_err_req_o[0]) begin
        if (c_first < 0) c_first = now;
        else c_req = now;
      end
      if (!committed && now > t_b + PROT_SLOT_PERIODS * PROT_PERIOD)
        tb_fail($sformatf("no slot in %0d periods puts the crowbar inside %s", PROT_SLOT_PERIODS,
                          prot_state_name(target)));
    end

    while (rail_state(0) != BVR_RAIL_FAULT) begin
      @(posedge clk);
      if (cycle_count > c_req + 4 * PROT_PERIOD) tb_fail("OV crowbar never latched");
    end
    c_fault    = cycle_count;
    delay      = c_fault - c_req - longint'(u_err_adc.latency[0]);
    calibrated = 1'b1;
    for (int p = 0; p < 6; p++) begin
      seen_state[p] = prot_state_prev[p];
      covered[seen_state[p]] = 1'b1;
    end
    $display("[%0d] OV crowbar: ERR_ADV %0d latency %0d then %0d, requests %0d and %0d cycles late, delay %0d",
             cycle_count, base_adv + pick_step, pick_lat1, u_err_adc.latency[0], c_first - r1,
             c_req - r2, delay);
    $display("[%0d] OV crowbar: planned %s on phase %0d by %0d cycles, states %s %s %s %s %s %s",
             cycle_count, prot_state_name(target), plan_phase, plan_margin,
             prot_state_name(seen_state[0]), prot_state_name(seen_state[1]),
             prot_state_name(seen_state[2]), prot_state_name(seen_state[3]),
             prot_state_name(seen_state[4]), prot_state_name(seen_state[5]));

    // Response per phase state
    wait_cycles(16);
    for (int p = 0; p < 6; p++) begin
      tb_check(!(prot_hs_rise_cyc[p] > c_fault + 1),
               $sformatf("OV in %s: phase %0d HS turned on after the crowbar",
                         prot_state_name(seen_state[p]), p));
      if (seen_state[p] == PROT_PH_DEAD_LH)
        tb_check(prot_ls_rise_cyc[p] >= c_fault - 1 && prot_ls_rise_cyc[p] <= c_fault + 3,
                 $sformatf("OV in DEAD_LH: phase %0d LS not back on at once", p));
      if (seen_state[p] == PROT_PH_HS_ON)
        tb_check(prot_hs_fall_cyc[p] >= c_fault - 1 && prot_hs_fall_cyc[p] <= c_fault + 3,
                 $sformatf("OV in HS_ON: phase %0d HS not ended at once", p));
      if (seen_state[p] != PROT_PH_LS_ON)
        tb_check(prot_ls_rise_cyc[p] >= c_fault - 1,
                 $sformatf("OV in %s: phase %0d LS never turned on", prot_state_name(seen_state[p]), p));
    end
    prot_check_fault_gates(0, 1'b1, "OV crowbar");
    prot_expect_reg(BVR_REG_FAULT0, 32'd1 << BVR_FLT_OV, "FAULT0 after OV");

    // Restore and restart
    pwm_cfg[15:8] = 8'(base_adv);
    apb_write(BVR_REG_PWM_CFG, pwm_cfg);
    u_err_adc.latency[0] = base_lat;
    prot_restart(0, BVR_FLT_OV, "OV states");
    wait_periods(8);
  end

  tb_check(covered[PROT_PH_LS_ON], "OV never landed in LS_ON");
  tb_check(covered[PROT_PH_DEAD_LH], "OV never landed in DEAD_LH");
  tb_check(covered[PROT_PH_HS_ON], "OV never landed in HS_ON");
  tb_check(covered[PROT_PH_DEAD_HL], "OV never landed in DEAD_HL");
endtask

// -----------------------------------------------------------------------------
// Shoot-through and flag qualification
// -----------------------------------------------------------------------------
function automatic int prot_sat205(int value);
  return (value > 205) ? 205 : value;
endfunction

task automatic test_shoot_backoff();
  logic [31:0] data;
  int          live_lh;
  int          live_hl;
  int          exp_lh;
  int          exp_hl;
  int          backoff;

  prot_start(0);
  apb_read(BVR_REG_DT_CFG, data);
  backoff = int'(data[7:0]);
  apb_write(BVR_REG_DT_CMD + 12'd8, 32'h0000_5A3C);
  wait_periods(3);
  prot_expect_reg(BVR_REG_DT_LIVE + 12'd8, 32'h0000_5A3C, "DT_LIVE 2 before the flag");

  // Flag for three cycles, then the back-off lands at the next boundary
  @(negedge clk);
  live_lh = int'(u_dut.bvr_opt_dt_lh[2*8+:8]);
  live_hl = int'(u_dut.bvr_opt_dt_hl[2*8+:8]);
  inj_shoot[2] = 1'b1;
  wait_cycles(3);
  @(negedge clk);
  inj_shoot[2] = 1'b0;
  wait_periods(3);

  exp_lh = prot_sat205(live_lh + backoff);
  exp_hl = prot_sat205(live_hl + backoff);
  apb_read(BVR_REG_DT_LIVE + 12'd8, data);
  tb_check(int'(data[7:0]) == exp_lh && int'(data[15:8]) == exp_hl,
           $sformatf("live dead times %0d/%0d after back-off, expected %0d/%0d", data[7:0],
                     data[15:8], exp_lh, exp_hl));
  tb_check(int'(data[23:16]) == exp_lh && int'(data[31:24]) == exp_hl,
           $sformatf("floors %0d/%0d after the flag, expected %0d/%0d", data[23:16], data[31:24],
                     exp_lh, exp_hl));
  prot_expect_reg(BVR_REG_SHOOT_CNT + 12'd8, 32'd1, "SHOOT_CNT 2");
  apb_read(BVR_REG_IRQ_STATUS, data);
  tb_check(data[2] === 1'b1, "IRQ_STATUS.SHOOT not set");
  tb_check(bvr_irq_o === 1'b1, "IRQ line low with SHOOT enabled");
  prot_expect_reg(BVR_REG_FAULT0, 32'd0, "FAULT0 after one shoot-through");
  tb_check(rail_state(0) == BVR_RAIL_REGULATE, "rail left REGULATE on a shoot-through flag");

  // Other phases untouched
  prot_expect_reg(BVR_REG_SHOOT_CNT + 12'd4, 32'd0, "SHOOT_CNT 1");
  apb_write(BVR_REG_IRQ_STATUS, 32'h4);
  apb_read(BVR_REG_IRQ_STATUS, data);
  tb_check(data[2] === 1'b0, "IRQ_STATUS.SHOOT not cleared by writing one");
endtask

task automatic test_shoot_at_205();
  prot_start(0);
  apb_write(BVR_REG_FLOOR + 12'd4, 32'h0000_CDCD);
  wait_periods(3);
  prot_expect_reg(BVR_REG_DT_LIVE + 12'd4, 32'hCDCD_CDCD, "DT_LIVE 1 with floors at 205");
  @(negedge clk);
  inj_shoot[1] = 1'b1;
  wait_cycles(3);
  @(negedge clk);
  inj_shoot[1] = 1'b0;
  prot_expect_fault(0, BVR_FLT_SHOOT, 1'b0, 2, "shoot-through at 205");
  apb_write(BVR_REG_FLOOR + 12'd4, 32'h0000_0000);
  prot_restart(0, BVR_FLT_SHOOT, "shoot-through at 205");
endtask

// One-cycle pulses on the asynchronous flags must not count, three-cycle
// pulses must.
task automatic test_flag_glitch();
  logic [31:0] floor_before;
  logic [31:0] data;
  prot_start(0);
  apb_read(BVR_REG_DT_LIVE + 12'd12, floor_before);

  @(negedge clk);
  inj_shoot[3]       = 1'b1;
  inj_stage_fault[4] = 1'b1;
  @(negedge clk);
  inj_shoot[3]       = 1'b0;
  inj_stage_fault[4] = 1'b0;
  wait_periods(3);

  prot_expect_reg(BVR_REG_SHOOT_CNT + 12'd12, 32'd0, "SHOOT_CNT 3 after a glitch");
  prot_expect_reg(BVR_REG_FAULT0, 32'd0, "FAULT0 after a glitch");
  apb_read(BVR_REG_IRQ_STATUS, data);
  tb_check(data[2:0] == 3'd0, $sformatf("IRQ_STATUS reads 0x%02h after a glitch", data));
  prot_expect_reg(BVR_REG_DT_LIVE + 12'd12, floor_before, "DT_LIVE 3 after a glitch");
  tb_check(rail_state(0) == BVR_RAIL_REGULATE, "rail left REGULATE on a glitch");

  @(negedge clk);
  inj_shoot[3] = 1'b1;
  wait_cycles(3);
  @(negedge clk);
  inj_shoot[3] = 1'b0;
  wait_periods(3);
  prot_expect_reg(BVR_REG_SHOOT_CNT + 12'd12, 32'd1, "SHOOT_CNT 3 after a three-cycle flag");
endtask

task automatic test_floor_saturate();
  prot_start(0);
  apb_write(BVR_REG_FLOOR + 12'd20, 32'h0000_E6E6);
  prot_expect_reg(BVR_REG_FLOOR + 12'd20, 32'h0000_CDCD, "FLOOR 5 after writing 230");
  wait_periods(3);
  prot_expect_reg(BVR_REG_DT_LIVE + 12'd20, 32'hCDCD_CDCD, "DT_LIVE 5 after writing 230");
  apb_write(BVR_REG_FLOOR + 12'd20, 32'h0000_00FF);
  prot_expect_reg(BVR_REG_FLOOR + 12'd20, 32'h0000_00CD, "FLOOR 5 after writing 255");
  wait_periods(3);
  tb_check(rail_state(0) == BVR_RAIL_REGULATE, "rail left REGULATE on a floor write");
endtask

// -----------------------------------------------------------------------------
// Short during soft start
// -----------------------------------------------------------------------------
// A 1 mOhm short is applied once the set point passes 400 mV, so the duty is
// at its clamp. Cycle-by-cycle OC must hold every phase near OC_LIMIT until
// the rail faults.
task automatic test_short_soft_start();
  logic [31:0] data;
  bit          shorted;
  longint      limit;
  real         limit_amps;

  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  prot_enable_rail(0, 800);
  prot_wait_state(0, BVR_RAIL_SOFT_START, 4, "short");
  while (bvr_vset_code_o[9:0] < 10'd400) begin
    @(posedge clk);
    if (rail_state(0) != BVR_RAIL_SOFT_START) tb_fail("rail left soft start before the short");
  end

  prot_peak_il    = 0.0;
  prot_track_peak = 1'b1;
  shorted         = 1'b1;
  limit           = cycle_count + 1000 * BVR_PERIOD_CYCLES;
  fork
    while (shorted) begin
      @(posedge clk);
      set_load(0, (u_plant.vout[0] > 0.0) ? u_plant.vout[0] / 1.0e-3 : 0.0);
    end
  join_none

  while (rail_state(0) != BVR_RAIL_FAULT && cycle_count < limit) @(posedge clk);
  wait_periods(2);
  shorted         = 1'b0;
  prot_track_peak = 1'b0;

  limit_amps = 0.1 * PROT_OC_LIMIT_DA;
  $display("[%0d] short: peak %0.1f A on phase %0d, limit %0.1f A", cycle_count, prot_peak_il,
           prot_peak_phase, limit_amps);
  tb_check(prot_peak_il <= PROT_PEAK_MARGIN * limit_amps,
           $sformatf("short: phase %0d peak %0.1f A above %0.0f%% of OC_LIMIT", prot_peak_phase,
                     prot_peak_il, 100.0 * PROT_PEAK_MARGIN));
  tb_check(rail_state(0) == BVR_RAIL_FAULT, "short: rail never faulted");
  apb_read(BVR_REG_FAULT0, data);
  tb_check(data[BVR_FLT_OC] || data[BVR_FLT_UV], $sformatf("short: FAULT0 reads 0x%02h", data));
  apb_read(BVR_REG_OC_CNT, data);
  tb_check(data != 32'd0, "short: no cycle-by-cycle cut counted");
  set_load(0, 0.0);
endtask

// -----------------------------------------------------------------------------
// Dead-time and floor writes landing mid-period
// -----------------------------------------------------------------------------
// Every dead interval seen on the phase must be either the old or the new
// value, switch once, and switch within two periods of the write.
task automatic prot_check_switch(int p, bit low_to_high, longint old_value, longint new_value,
                                 longint c_write, bit in_progress, string what);
  longint seen_q[$];
  longint cyc_q[$];
  bit     switched;
  longint c_switch;

  if (low_to_high) begin
    seen_q = prot_dt_lh_seen[p];
    cyc_q  = prot_dt_lh_cyc[p];
  end else begin
    seen_q = prot_dt_hl_seen[p];
    cyc_q  = prot_dt_hl_cyc[p];
  end
  switched = 1'b0;
  c_switch = 0;
  tb_check(seen_q.size() >= 3, $sformatf("%s: only %0d intervals seen", what, seen_q.size()));
  foreach (seen_q[i]) begin
    if (seen_q[i] != old_value && seen_q[i] != new_value)
      tb_check(1'b0, $sformatf("%s: phase %0d %s interval of %0d ticks, expected %0d or %0d", what,
                               p, low_to_high ? "LH" : "HL", seen_q[i], old_value, new_value));
    else if (seen_q[i] == new_value && !switched) begin
      switched = 1'b1;
      c_switch = cyc_q[i];
    end else if (seen_q[i] == old_value && switched && old_value != new_value)
      tb_check(1'b0, $sformatf("%s: phase %0d went back to %0d ticks", what, p, old_value));
  end
  tb_check(switched, $sformatf("%s: new value %0d never applied", what, new_value));
  tb_check(c_switch <= c_write + 2 * BVR_PERIOD_CYCLES + 16,
           $sformatf("%s: new value applied %0d cycles after the write", what, c_switch - c_write));
  if (in_progress && seen_q.size() > 0)
    tb_check(seen_q[0] == old_value, $sformatf("%s: interval in progress at the write was %0d ticks",
                                               what, seen_q[0]));
endtask

task automatic test_dt_write_mid();
  longint c_write;
  int     p;

  p = 1;
  reset_dut(8);
  wait_cycles(8);
  prot_enable_rail(0, 800);
  prot_wait_state(0, BVR_RAIL_SOFT_START, 4, "dead-time write");
  wait_periods(40);

  // DT_CMD 205 to 40, written while DEAD_LH of the phase is running
  @(posedge clk);
  while (!(prot_ls_q[p] && !bvr_gate_ls_o[p])) @(posedge clk);
  prot_clear_record();
  prot_record = 1'b1;
  c_write = cycle_count;
  apb_write(BVR_REG_DT_CMD + 12'(4 * p), 32'h0000_2828);
  wait_periods(5);
  prot_record = 1'b0;
  prot_check_switch(p, 1'b1, 205, 40, c_write, 1'b1, "DT_CMD mid DEAD_LH");
  prot_check_switch(p, 1'b0, 205, 40, c_write, 1'b1, "DT_CMD mid DEAD_LH");

  // FLOOR 0 to 100, written just after HS off
  @(posedge clk);
  while (!(prot_hs_q[p] && !bvr_gate_hs_o[p])) @(posedge clk);
  prot_clear_record();
  prot_record = 1'b1;
  c_write = cycle_count;
  apb_write(BVR_REG_FLOOR + 12'(4 * p), 32'h0000_6464);
  wait_periods(5);
  prot_record = 1'b0;
  prot_check_switch(p, 1'b1, 40, 100, c_write, 1'b0, "FLOOR mid period");
  prot_check_switch(p, 1'b0, 40, 100, c_write, 1'b1, "FLOOR mid period");

  // DT_CMD back to 205 and floor to 0 in one period, written in DEAD_HL
  @(posedge clk);
  while (!(prot_hs_q[p] && !bvr_gate_hs_o[p])) @(posedge clk);
  prot_clear_record();
  prot_record = 1'b1;
  c_write = cycle_count;
  apb_write(BVR_REG_DT_CMD + 12'(4 * p), 32'h0000_CDCD);
  apb_write(BVR_REG_FLOOR + 12'(4 * p), 32'h0000_0000);
  wait_periods(5);
  prot_record = 1'b0;
  prot_check_switch(p, 1'b1, 100, 205, c_write, 1'b0, "DT_CMD and FLOOR in one period");
  prot_check_switch(p, 1'b0, 100, 205, c_write, 1'b1, "DT_CMD and FLOOR in one period");
  tb_check(rail_state(0) == BVR_RAIL_SOFT_START, "rail left soft start during the writes");
endtask

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
task automatic test_reset_mid_reg();
  logic [31:0] data;
  prot_start(0);
  wait_cycles($urandom_range(0, BVR_PERIOD_CYCLES - 1));

  // Assert away from the clock edges, then look before the next edge
  @(posedge clk);
  #(1000);
  rst_n       = 1'b0;
  rail_en_pin = '0;
  #(10);
  tb_check(bvr_gate_hs_o === 6'd0 && bvr_gate_ls_o === 6'd0,
           $sformatf("gates hs %b ls %b right after reset assertion", bvr_gate_hs_o, bvr_gate_ls_o));
  @(posedge clk);
  #(10);
  tb_check(bvr_gate_hs_o === 6'd0 && bvr_gate_ls_o === 6'd0, "gates not low in the reset cycle");
  tb_check(bvr_pready_o === 1'b0, "PREADY high in reset");
  repeat (6) @(negedge clk);
  rst_n = 1'b1;
  apb_read(BVR_REG_CTRL, data);
  tb_check(data == ((RAILS == 2) ? 32'h3 : 32'h1), $sformatf("CTRL reads 0x%08h after reset", data));
  prot_expect_reg(BVR_REG_FAULT0, 32'd0, "FAULT0 after reset");
  prot_expect_reg(BVR_REG_STATUS, 32'd0, "STATUS after reset");
  tb_check(rail_state(0) == BVR_RAIL_OFF, "rail not OFF after reset");
  wait_periods(4);
  tb_check(bvr_gate_hs_o === 6'd0, "HS switching after reset with the rail not restarted");
endtask

// Reads of nonzero reset values whose setup phase is the first cycle after
// rst_n is released
task automatic prot_first_access(input logic [11:0] addr, input logic [31:0] value, input string what);
  logic [31:0] data;
  logic        slverr;
  @(negedge clk);
  rst_n = 1'b0;
  repeat (7) @(negedge clk);
  fork
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
    apb_xfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  join
  tb_check(!slverr, $sformatf("%s: PSLVERR on the first access", what));
  tb_check(data === value, $sformatf("%s: first access reads 0x%08h, expected 0x%08h", what, data,
                                     value));
endtask

task automatic test_reset_first_access();
  reset_dut(8);
  wait_cycles(8);
  prot_first_access(BVR_REG_ID, BVR_ID_VALUE, "ID");
  prot_first_access(BVR_REG_PWM_CFG, 32'h0018_3020, "PWM_CFG");
  prot_first_access(rail_reg(0, BVR_RREG_VSET), 32'h0001_0320, "VSET");
  prot_first_access(BVR_REG_DT_LIVE, 32'h0000_CDCD, "DT_LIVE 0");
endtask

// Reset asserted in the access phase of a write. The port must hold PREADY
// low until the internal reset is released and then complete the transfer.
task automatic test_reset_during_apb();
  logic [31:0] data;
  logic        slverr;
  bit          timeout;
  prot_start(0);

  fork
    u_apb.xfer(1'b1, rail_reg(0, BVR_RREG_ERR_BAND), 32'h0000_0021, 4'hF, data, slverr, timeout);
    begin
      // Reset between the falling edge that opens the access phase and the
      // rising edge that would complete it
      @(posedge bvr_penable_i);
      #(10);
      rst_n       = 1'b0;
      rail_en_pin = '0;
      #(10);
      tb_check(bvr_gate_hs_o === 6'd0 && bvr_gate_ls_o === 6'd0, "gates not low on reset in an access");
      repeat (8) @(negedge clk);
      rst_n = 1'b1;
    end
  join
  tb_check(!timeout, "write interrupted by reset never completed");
  tb_check(!slverr, "write interrupted by reset completed with PSLVERR");
  prot_expect_reg(rail_reg(0, BVR_RREG_ERR_BAND), 32'h0000_0021, "ERR_BAND after the reset-time write");
  prot_expect_reg(rail_reg(0, BVR_RREG_VSET), 32'h0001_0320, "VSET after reset");
  prot_expect_reg(BVR_REG_IRQ_ENABLE, 32'd0, "IRQ_ENABLE after reset");
  tb_check(rail_state(0) == BVR_RAIL_OFF, "rail not OFF after reset");
endtask

// Known outputs and low gates from the first cycle of reset on, from a random
// initial state
task automatic test_random_init();
  int bad;
  bad = 0;
  @(posedge clk);
  repeat (7) begin
    @(posedge clk);
    #(10);
    if (bvr_gate_hs_o !== 6'd0 || bvr_gate_ls_o !== 6'd0) bad++;
    if (bvr_pready_o !== 1'b0) bad++;
  end
  tb_check(bad == 0, $sformatf("%0d reset cycles with gates on, unknown or PREADY high", bad));
  @(negedge clk);
  rst_n = 1'b1;
  bad = 0;
  repeat (4 * BVR_PERIOD_CYCLES) begin
    @(posedge clk);
    #(10);
    if (bvr_gate_hs_o !== 6'd0 || bvr_gate_ls_o !== 6'd0) bad++;
    if ($isunknown({bvr_fine_hs_o, bvr_fine_ls_o, bvr_irq_o, bvr_pready_o, bvr_pslverr_o,
                    bvr_err_req_o, bvr_iph_req_o, bvr_vin_req_o, bvr_iin_req_o, bvr_vset_code_o,
                    bvr_prdata_o}))
      bad++;
  end
  tb_check(bad == 0, $sformatf("%0d cycles after reset with gates on or an unknown output", bad));
  tb_check(bvr_irq_o === 1'b0, "IRQ high after reset");
  tb_check(bvr_vset_code_o === '0, "set-point code nonzero with every rail off");
endtask

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
task automatic test_reg_reset();
  reset_dut(8);
  wait_cycles(8);

  prot_expect_reg(BVR_REG_ID, BVR_ID_VALUE, "ID");
  prot_expect_reg(BVR_REG_BUILD, prot_build_value(), "BUILD");
  // One RAIL_EN bit per rail, and rail-1 registers exist only with two rails
  prot_expect_reg(BVR_REG_CTRL, (RAILS == 2) ? 32'h0000_0003 : 32'h0000_0001, "CTRL");
  prot_expect_reg(BVR_REG_STATUS, 32'h0, "STATUS");
  prot_expect_reg(BVR_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
  prot_expect_reg(BVR_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
  prot_expect_reg(BVR_REG_FAULT0, 32'h0, "FAULT0");
  if (RAILS == 2) prot_expect_reg(BVR_REG_FAULT1, 32'h0, "FAULT1");
  else prot_expect_slverr(1'b0, BVR_REG_FAULT1, "FAULT1 read in the six-phase build");
  prot_expect_reg(BVR_REG_COMMIT, 32'h0, "COMMIT");
  prot_expect_reg(BVR_REG_CNT_CLEAR, 32'h0, "CNT_CLEAR");
  prot_expect_reg(BVR_REG_PWM_CFG, 32'h0018_3020, "PWM_CFG");
  prot_expect_reg(BVR_REG_COMP_CLAMP, 32'h2000_0040, "COMP_CLAMP");
  prot_expect_reg(BVR_REG_PROT_OC, 32'h0008_0190, "PROT_OC");
  prot_expect_reg(BVR_REG_PROT_VOLT, 32'h0008_CE32, "PROT_VOLT");
  prot_expect_reg(BVR_REG_SHARE, 32'h0100_0016, "SHARE");
  prot_expect_reg(BVR_REG_DT_CFG, 32'h0000_0008, "DT_CFG");
  prot_expect_reg(BVR_REG_FE_ERR_CFG, 32'h0300_0000, "FE_ERR_CFG");
  prot_expect_reg(BVR_REG_FE_ERR_FROZEN, 32'h0000_0100, "FE_ERR_FROZEN");
  for (int c = 0; c < RAILS; c++) begin
    prot_expect_reg(BVR_REG_FE_RANGE + 12'(4 * c), 32'h007F_0080, "error FE_RANGE");
    prot_expect_reg(BVR_REG_FE_CHAN + 12'(4 * c), 32'h0040_0000, "error FE_CHAN");
  end
  for (int c = 2; c < 8; c++) begin
    prot_expect_reg(BVR_REG_FE_RANGE + 12'(4 * c), 32'h01FF_0200, "phase FE_RANGE");
    prot_expect_reg(BVR_REG_FE_CHAN + 12'(4 * c), 32'h0040_4001, "phase FE_CHAN");
  end
  prot_expect_reg(BVR_REG_FE_RANGE + 12'd32, 32'h0FFF_0000, "input V FE_RANGE");
  prot_expect_reg(BVR_REG_FE_CHAN + 12'd32, 32'h0040_0001, "input V FE_CHAN");
  prot_expect_reg(BVR_REG_FE_RANGE + 12'd36, 32'h0FFF_0000, "input I FE_RANGE");
  prot_expect_reg(BVR_REG_FE_CHAN + 12'd36, 32'h0040_4001, "input I FE_CHAN");
  prot_expect_reg(BVR_REG_OPT_CTRL, 32'h4010_0400, "OPT_CTRL");
  prot_expect_reg(BVR_REG_OPT_SETTLE, 32'h0000_0100, "OPT_SETTLE");
  prot_expect_reg(BVR_REG_PE_CFG, 32'h3004_0807, "PE_CFG");
  prot_expect_reg(BVR_REG_PE_VAR_INIT, 32'h0100_0000, "PE_VAR_INIT");
  prot_expect_reg(BVR_REG_PE_LIMITS, 32'h0014_0008, "PE_LIMITS");
  prot_expect_reg(BVR_REG_LEARN_SEL, 32'h0, "LEARN_SEL");
  prot_expect_reg(BVR_REG_LEARN, 32'h0000_CDCD, "LEARN");
  prot_expect_reg(BVR_REG_OPT_STATUS, 32'h0, "OPT_STATUS");
  prot_expect_reg(BVR_REG_OPT_DECISIONS, 32'h0, "OPT_DECISIONS");
  prot_expect_reg(BVR_REG_PE_DP, 32'h0, "PE_DP");
  prot_expect_reg(BVR_REG_PE_Z, 32'h0, "PE_Z");
  prot_expect_reg(BVR_REG_PE_VAR_LO, 32'h0100_0000, "PE_VAR_LO");
  prot_expect_reg(BVR_REG_PE_VAR_HI, 32'h0, "PE_VAR_HI");
  prot_expect_reg(BVR_REG_PE_STATUS, 32'h0, "PE_STATUS");
  prot_expect_reg(BVR_REG_PHASE_STATE, 32'h0, "PHASE_STATE");

  for (int r = 0; r < RAILS; r++) begin
    prot_expect_reg(rail_reg(r, BVR_RREG_VSET), 32'h0001_0320, $sformatf("VSET %0d", r));
    prot_expect_reg(rail_reg(r, BVR_RREG_SHED), 32'h0040_0000, $sformatf("SHED %0d", r));
    prot_expect_reg(rail_reg(r, BVR_RREG_SHED_THR), 32'h0064_0096, $sformatf("SHED_THR %0d", r));
    prot_expect_reg(rail_reg(r, BVR_RREG_ERR_BAND), 32'h0000_000A, $sformatf("ERR_BAND %0d", r));
    prot_expect_reg(rail_reg(r, BVR_RREG_COEF01), u_dut.u_comp_ref.reset_word(r, 0),
                    $sformatf("COEF01 %0d", r));
    prot_expect_reg(rail_reg(r, BVR_RREG_COEF23), u_dut.u_comp_ref.reset_word(r, 1),
                    $sformatf("COEF23 %0d", r));
    prot_expect_reg(rail_reg(r, BVR_RREG_COEF45), u_dut.u_comp_ref.reset_word(r, 2),
                    $sformatf("COEF45 %0d", r));
    prot_expect_reg(rail_reg(r, BVR_RREG_COEF_SHIFT), u_dut.u_comp_ref.reset_word(r, 3),
                    $sformatf("COEF_SHIFT %0d", r));
    prot_expect_reg(rail_reg(r, BVR_RREG_BAND_THR01), 32'h015E_0096, $sformatf("BAND_THR01 %0d", r));
    prot_expect_reg(rail_reg(r, BVR_RREG_BAND_THR2H), 32'h0014_0258, $sformatf("BAND_THR2H %0d", r));
    prot_expect_reg(rail_reg(r, BVR_RREG_DUTY), 32'h0, $sformatf("DUTY %0d", r));
    prot_expect_reg(rail_reg(r, BVR_RREG_IRAIL), 32'h0, $sformatf("IRAIL %0d", r));
    for (int band = 0; band < 4; band++)
      prot_expect_reg(BVR_REG_DT_TABLE + 12'(4 * (4 * r + band)), 32'h0000_CDCD,
                      $sformatf("DT_TABLE %0d", 4 * r + band));
  end

  for (int p = 0; p < 6; p++) begin
    prot_expect_reg(BVR_REG_DT_LIVE + 12'(4 * p), 32'h0000_CDCD, $sformatf("DT_LIVE %0d", p));
    prot_expect_reg(BVR_REG_DT_CMD + 12'(4 * p), 32'h0000_CDCD, $sformatf("DT_CMD %0d", p));
    prot_expect_reg(BVR_REG_FLOOR + 12'(4 * p), 32'h0, $sformatf("FLOOR %0d", p));
    prot_expect_reg(BVR_REG_SHOOT_CNT + 12'(4 * p), 32'h0, $sformatf("SHOOT_CNT %0d", p));
  end
  for (int c = 0; c < 10; c++)
    if (c == 1 && RAILS == 1)
      prot_expect_slverr(1'b0, BVR_REG_REJ_CNT + 12'd4, "REJ_CNT 1 read in the six-phase build");
    else prot_expect_reg(BVR_REG_REJ_CNT + 12'(4 * c), 32'h0, $sformatf("REJ_CNT %0d", c));
  prot_expect_reg(BVR_REG_OC_CNT, 32'h0, "OC_CNT");
endtask

task automatic prot_expect_slverr(input logic write, input logic [11:0] addr, input string what);
  logic [31:0] data;
  logic        slverr;
  apb_xfer(write, addr, 32'hFFFF_FFFF, write ? 4'hF : 4'h0, data, slverr);
  tb_check(slverr === 1'b1, $sformatf("%s at 0x%03h completed without PSLVERR", what, addr));
endtask

task automatic test_reg_errors();
  logic [11:0] unmapped[$];
  logic [11:0] read_only[$];
  logic [31:0] value_old;
  logic [31:0] value_new;

  reset_dut(8);
  wait_cycles(8);

  unmapped = '{12'h064, 12'h0FC, 12'h218, 12'h238, 12'h258, 12'h328, 12'h34C, 12'h400,
               12'hFFC};
  unmapped.push_back(rail_reg(0, 12'h030));
  foreach (unmapped[i]) begin
    prot_expect_slverr(1'b0, unmapped[i], "read of an unmapped address");
    prot_expect_slverr(1'b1, unmapped[i], "write to an unmapped address");
  end

  read_only = '{BVR_REG_ID, BVR_REG_BUILD, BVR_REG_STATUS, BVR_REG_DT_LIVE, BVR_REG_DT_LIVE + 12'd20,
                BVR_REG_REJ_CNT, BVR_REG_REJ_CNT + 12'd36, BVR_REG_OC_CNT, BVR_REG_SHOOT_CNT,
                BVR_REG_SHOOT_CNT + 12'd20};
  read_only.push_back(rail_reg(0, BVR_RREG_DUTY));
  read_only.push_back(rail_reg(0, BVR_RREG_IRAIL));
  foreach (read_only[i]) begin
    apb_read(read_only[i], value_old);
    prot_expect_slverr(1'b1, read_only[i], "write to a read-only register");
    apb_read(read_only[i], value_new);
    tb_check(value_new == value_old, $sformatf("write to read-only 0x%03h changed it", read_only[i]));
  end

  // Neighbours of the rejected writes are unchanged
  prot_expect_reg(BVR_REG_FE_CHAN + 12'd36, 32'h0040_4001, "input I FE_CHAN after rejected writes");
  prot_expect_reg(BVR_REG_DT_CMD, 32'h0000_CDCD, "DT_CMD 0 after rejected writes");
  prot_expect_reg(BVR_REG_FLOOR + 12'd20, 32'h0, "FLOOR 5 after rejected writes");
  prot_expect_reg(rail_reg(0, BVR_RREG_BAND_THR2H), 32'h0014_0258, "BAND_THR2H after rejected writes");
endtask

// Shadow write, live copy at the boundary, UPDATE_PENDING and byte strobes
task automatic test_reg_shadow();
  logic [31:0] data;
  logic        slverr;
  longint      c_boundary;

  reset_dut(8);
  wait_cycles(8);

  prot_wait_boundary();
  c_boundary = cycle_count;
  wait_cycles(40);
  apb_write(BVR_REG_DT_CMD + 12'd12, 32'h0000_7050);
  prot_expect_reg(BVR_REG_DT_CMD + 12'd12, 32'h0000_7050, "DT_CMD 3 shadow");
  apb_read(BVR_REG_STATUS, data);
  tb_check(data[16] === 1'b1, "UPDATE_PENDING clear after a shadow write");
  prot_expect_reg(BVR_REG_DT_LIVE + 12'd12, 32'h0000_CDCD, "DT_LIVE 3 before the boundary");
  tb_check(cycle_count - c_boundary < PROT_PERIOD - 4, "shadow checks ran past the boundary");

  prot_wait_boundary();
  wait_cycles(4);
  apb_read(BVR_REG_STATUS, data);
  tb_check(data[16] === 1'b0, "UPDATE_PENDING still set after the boundary");
  prot_expect_reg(BVR_REG_DT_LIVE + 12'd12, 32'h0000_7050, "DT_LIVE 3 after the boundary");
  tb_check(u_dut.bvr_opt_dt_lh[3*8+:8] == 8'h50 && u_dut.bvr_opt_dt_hl[3*8+:8] == 8'h70,
           "live dead-time nets do not follow the boundary");

  // Byte strobes: only the HL byte
  apb_xfer(1'b1, BVR_REG_DT_CMD + 12'd12, 32'h0000_3344, 4'b0010, data, slverr);
  tb_check(!slverr, "PSLVERR on a strobed write");
  prot_expect_reg(BVR_REG_DT_CMD + 12'd12, 32'h0000_3350, "DT_CMD 3 after a byte write");
  apb_xfer(1'b1, rail_reg(0, BVR_RREG_VSET), 32'h00AA_0155, 4'b0001, data, slverr);
  prot_expect_reg(rail_reg(0, BVR_RREG_VSET), 32'h0001_0355, "VSET after a low byte write");

  // Values below the hard floor are raised on the live side only
  apb_write(BVR_REG_DT_CMD + 12'd16, 32'h0000_0203);
  prot_expect_reg(BVR_REG_DT_CMD + 12'd16, 32'h0000_0203, "DT_CMD 4 shadow below the hard floor");
  wait_periods(2);
  tb_check(u_dut.bvr_opt_dt_lh[4*8+:8] >= 8'd10 && u_dut.bvr_opt_dt_hl[4*8+:8] >= 8'd10,
           "live dead time below the hard floor");
endtask

// Interrupt set, mask and clear on the reject status bit
task automatic test_reg_irq();
  logic [31:0] data;

  // With every rail off the input current reads one code, which the stuck
  // detector would reject. Offset and noise keep that source of REJECT away.
  u_vi_adc.offset_lsb[1] = 100.0;
  u_vi_adc.noise_lsb[1]  = 3.0;
  reset_dut(8);
  wait_cycles(8);
  tb_check(bvr_irq_o === 1'b0, "IRQ high after reset");

  // Every input-voltage sample out of range
  apb_write(BVR_REG_FE_RANGE + 12'd32, 32'h0000_0FFF);
  wait_periods(4);
  apb_read(BVR_REG_IRQ_STATUS, data);
  tb_check(data[4] === 1'b1, $sformatf("IRQ_STATUS.REJECT not set, reads 0x%02h", data));
  tb_check(bvr_irq_o === 1'b0, "IRQ high with every source masked");
  apb_read(BVR_REG_REJ_CNT + 12'd32, data);
  tb_check(data != 32'd0, "input-voltage rejects not counted");

  // Enable acts at once
  apb_write(BVR_REG_IRQ_ENABLE, 32'h10);
  wait_cycles(2);
  tb_check(bvr_irq_o === 1'b1, "IRQ low with REJECT set and enabled");
  apb_write(BVR_REG_IRQ_ENABLE, 32'h0F);
  wait_cycles(2);
  tb_check(bvr_irq_o === 1'b0, "IRQ high after masking REJECT");

  // Clear only once the cause has gone
  apb_write(BVR_REG_FE_RANGE + 12'd32, 32'h0FFF_0000);
  wait_periods(3);
  apb_write(BVR_REG_IRQ_STATUS, 32'h0F);
  apb_read(BVR_REG_IRQ_STATUS, data);
  tb_check(data[4] === 1'b1, "writing one to other bits cleared REJECT");
  apb_write(BVR_REG_IRQ_STATUS, 32'h10);
  apb_read(BVR_REG_IRQ_STATUS, data);
  tb_check(data[4] === 1'b0, "REJECT not cleared by writing one");
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  wait_periods(2);
  tb_check(bvr_irq_o === 1'b0, "IRQ high with no source set");

  // Counter clear pulses
  apb_write(BVR_REG_CNT_CLEAR, 32'h1);
  prot_expect_reg(BVR_REG_REJ_CNT + 12'd32, 32'h0, "REJ_CNT 8 after CNT_CLEAR");
  prot_expect_reg(BVR_REG_CNT_CLEAR, 32'h0, "CNT_CLEAR reads back");
endtask

// Coefficient commits at spread positions in the period, checked against the
// compensator reference model
task automatic test_comp_commit();
  logic [31:0] data;
  int          commits;
  logic [31:0] coef01;
  logic [31:0] coef23;
  int          b0;
  int          b1;
  int          b2;

  if (!u_dut.u_comp_ref.enabled) tb_fail("comp_commit needs +COMP_REF");
  prot_start(0);
  commits = u_dut.u_comp_ref.bank_switches;
  apb_read(rail_reg(0, BVR_RREG_COEF01), coef01);
  apb_read(rail_reg(0, BVR_RREG_COEF23), coef23);
  b0 = int'($signed(coef01[15:0]));
  b1 = int'($signed(coef01[31:16]));
  b2 = int'($signed(coef23[15:0]));

  for (int k = 0; k < 8; k++) begin
    prot_wait_boundary();
    wait_cycles(k * 37 + $urandom_range(0, 7));
    // Alternate between the reference bank and one with 7/8 of its gain
    if (k % 2 == 0) begin
      apb_write(rail_reg(0, BVR_RREG_COEF01), {16'(b1 * 7 / 8), 16'(b0 * 7 / 8)});
      apb_write(rail_reg(0, BVR_RREG_COEF23), {coef23[31:16], 16'(b2 * 7 / 8)});
    end else begin
      apb_write(rail_reg(0, BVR_RREG_COEF01), coef01);
      apb_write(rail_reg(0, BVR_RREG_COEF23), coef23);
    end
    apb_write(BVR_REG_COMMIT, 32'h1);
    apb_read(BVR_REG_COMMIT, data);
    tb_check(data[0] === 1'b1, "COMMIT bit clear before the boundary");
    apb_read(BVR_REG_STATUS, data);
    tb_check(data[17] === 1'b1, "STATUS commit pending 0 clear before the boundary");
    wait_periods(3);
    apb_read(BVR_REG_COMMIT, data);
    tb_check(data[0] === 1'b0, "COMMIT bit still set three periods later");
  end

  wait_periods(8);
  tb_check(u_dut.u_comp_ref.bank_switches - commits == 8,
           $sformatf("reference model saw %0d bank switches for 8 commits",
                     u_dut.u_comp_ref.bank_switches - commits));
  tb_check(u_dut.u_comp_ref.checked_cnt > 100,
           $sformatf("only %0d duty updates compared", u_dut.u_comp_ref.checked_cnt));
  tb_check(u_dut.u_comp_ref.max_latency <= 24,
           $sformatf("error-to-duty latency %0d cycles", u_dut.u_comp_ref.max_latency));
  $display("[%0d] compensator: %0d updates compared, latency %0d cycles", cycle_count,
           u_dut.u_comp_ref.checked_cnt, u_dut.u_comp_ref.max_latency);
  tb_check(rail_state(0) == BVR_RAIL_REGULATE, "rail left REGULATE across the commits");
endtask

// Edge reference model over steady regulation, with the trim and duty moving
task automatic test_edge_model();
  if (!u_dut.u_edge_model.enabled) tb_fail("edge_model needs +EDGE_MODEL");
  prot_start(0);
  set_load(0, 30.0);
  wait_periods(40);
  set_load(0, 5.0);
  wait_periods(40);
  tb_check(u_dut.u_edge_model.checked_cnt > 400,
           $sformatf("edge model compared only %0d cycles", u_dut.u_edge_model.checked_cnt));
  tb_check(u_dut.u_edge_model.mismatch_cnt == 0,
           $sformatf("edge model saw %0d mismatches", u_dut.u_edge_model.mismatch_cnt));
  tb_check(u_dut.u_offset_chk.checked_cnt > 200,
           $sformatf("offset checker compared only %0d starts", u_dut.u_offset_chk.checked_cnt));
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
// Tests of this file, one initial block each in tb_top
`define BVR_PROT_TESTS \
  `BVR_TEST(fault_oc_persist) \
  `BVR_TEST(fault_ov) \
  `BVR_TEST(fault_ov_states) \
  `BVR_TEST(fault_uv) \
  `BVR_TEST(fault_stage) \
  `BVR_TEST(fault_err_stale) \
  `BVR_TEST(fault_err_frozen) \
  `BVR_TEST(shoot_backoff) \
  `BVR_TEST(shoot_at_205) \
  `BVR_TEST(flag_glitch) \
  `BVR_TEST(floor_saturate) \
  `BVR_TEST(short_soft_start) \
  `BVR_TEST(dt_write_mid) \
  `BVR_TEST(reset_mid_reg) \
  `BVR_TEST(reset_first_access) \
  `BVR_TEST(reset_during_apb) \
  `BVR_TEST(random_init) \
  `BVR_TEST(reg_reset) \
  `BVR_TEST(reg_errors) \
  `BVR_TEST(reg_shadow) \
  `BVR_TEST(reg_irq) \
  `BVR_TEST(comp_commit) \
  `BVR_TEST(edge_model)

