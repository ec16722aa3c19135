// =============================================================================
// tests_edge.svh : deep-ring restart, late-start cut, rail-B races
// =============================================================================

// -----------------------------------------------------------------------------
// Period and write monitor
// -----------------------------------------------------------------------------
// A cycle is named by cycle_count as read during it, so an edge seen at the
// rising edge that ends cycle c lies at tick 32 c plus its fine code.
int     edge_period;
longint edge_boundary_cycle;
longint edge_boundary_list[$];
int     edge_write_cnt;
int     edge_write_period;
int     edge_write_lag;

initial begin
  edge_period    = 0;
  edge_write_lag = -1;
end

always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    edge_period = 0;
    edge_boundary_list.delete();
  end else if (u_dut.bvr_dpwm_period === 1'b1) begin
    edge_period++;
    edge_boundary_cycle = cycle_count;
    edge_boundary_list.push_back(cycle_count);
  end
end

always @(posedge clk) begin
  if (bvr_psel_i && bvr_penable_i && bvr_pready_o && bvr_pwrite_i) begin
    edge_write_cnt    = int'(u_dut.bvr_dpwm_cnt);
    edge_write_period = edge_period;
  end
end

// The boundary counter and a test process both wake on the falling edge, so
// the count of the present period is formed from either order.
function automatic int edge_period_now();
  if (u_dut.bvr_dpwm_period === 1'b1 && edge_boundary_cycle != cycle_count) return edge_period + 1;
  return edge_period;
endfunction

task automatic edge_wait_cnt(int cnt);
  @(negedge clk);
  while (int'(u_dut.bvr_dpwm_cnt) != cnt) @(negedge clk);
endtask

task automatic edge_wait_at(int period, int cnt, string what);
  if (edge_period_now() > period ||
      (edge_period_now() == period && int'(u_dut.bvr_dpwm_cnt) > cnt))
    tb_fail($sformatf("%s: period %0d count %0d has passed", what, period, cnt));
  @(negedge clk);
  while (!(edge_period_now() == period && int'(u_dut.bvr_dpwm_cnt) == cnt)) @(negedge clk);
endtask

// Cycles from the count read at a falling edge to the cycle in which a write
// issued there completes, measured once with a write that changes nothing
task automatic edge_measure_lag();
  logic [31:0] data;
  int          issued;
  apb_read(BVR_REG_IRQ_ENABLE, data);
  edge_wait_cnt(100);
  issued = int'(u_dut.bvr_dpwm_cnt);
  apb_write(BVR_REG_IRQ_ENABLE, data);
  edge_write_lag = edge_write_cnt - issued;
  if (edge_write_lag < 1 || edge_write_lag > 8)
    tb_fail($sformatf("APB write completes %0d cycles after issue", edge_write_lag));
endtask

// Write that completes in the cycle with count cnt of the given period
task automatic edge_write_at(int period, int cnt, logic [11:0] addr, logic [31:0] data,
                             string what);
  int issue_period;
  int issue_cnt;
  if (edge_write_lag < 0) edge_measure_lag();
  issue_cnt    = cnt - edge_write_lag;
  issue_period = period;
  if (issue_cnt < 0) begin
    issue_cnt += BVR_PERIOD_CYCLES;
    issue_period--;
  end
  edge_wait_at(issue_period, issue_cnt, what);
  apb_write(addr, data);
  tb_check(edge_write_period == period && edge_write_cnt == cnt,
           $sformatf("%s: write completed at count %0d, not %0d", what, edge_write_cnt, cnt));
endtask

// -----------------------------------------------------------------------------
// Restart from the bottom of the crowbar ring
// -----------------------------------------------------------------------------
// The output is lifted 200 mV above its set point, as in the other OV
// restart tests, and nothing else is done to the plant. The fault is cleared
// in the cycle the crowbarred output stops falling.
localparam real RING_STEP_V         = 0.2;
localparam real RING_LOAD_A         = 0.1;
localparam real RING_OTHER_AMPS[2]  = '{15.0, 8.0};
localparam int  RING_MV[2]          = '{800, 1000};
localparam real RING_BAND_V         = 30.0e-3;
localparam int  RING_TROUGH_PERIODS = 200;
localparam int  RING_START_MARGIN   = 600;
localparam int  RING_TRACE_PERIODS  = 50;

bit         ring_on;
int         ring_rail;
longint     ring_clear_cycle;
bit         ring_started;
longint     ring_start_cycle;
int         ring_vset_start;
real        ring_vout_start;
bit         ring_regulating;
longint     ring_regulate_cycle;
bit         ring_fault_seen;
real        ring_low;
real        ring_high;
real        ring_reg_low;
real        ring_reg_high;
real        ring_il_low;
real        ring_il_high;
int         ring_err_last;
int         ring_err_low;
int         ring_err_high;
int         ring_samples;
logic [1:0] ring_state_q;

initial ring_on = 1'b0;

always @(posedge clk) begin
  if (ring_on) begin
    logic [1:0] state;
    real        volts;

    state = rail_state(ring_rail);
    volts = u_plant.vout[ring_rail];
    if (state == BVR_RAIL_FAULT && ring_state_q != BVR_RAIL_FAULT) ring_fault_seen = 1'b1;
    if (!ring_started && state == BVR_RAIL_SOFT_START) begin
      ring_started     = 1'b1;
      ring_start_cycle = cycle_count;
      ring_vset_start  = int'(bvr_vset_code_o[ring_rail*10+:10]);
      ring_vout_start  = volts;
    end
    if (!ring_regulating && state == BVR_RAIL_REGULATE) begin
      ring_regulating     = 1'b1;
      ring_regulate_cycle = cycle_count;
    end
    if (volts < ring_low) ring_low = volts;
    if (volts > ring_high) ring_high = volts;
    if (ring_regulating) begin
      if (volts < ring_reg_low) ring_reg_low = volts;
      if (volts > ring_reg_high) ring_reg_high = volts;
    end
    for (int p = 0; p < 6; p++) begin
      if (u_plant.rail_of[p] != ring_rail) continue;
      if (u_plant.il[p] < ring_il_low) ring_il_low = u_plant.il[p];
      if (u_plant.il[p] > ring_il_high) ring_il_high = u_plant.il[p];
    end
    if (bvr_err_vld_i[ring_rail]) begin
      ring_err_last = int'($signed(bvr_err_data_i[ring_rail*8+:8]));
      if (ring_err_last < ring_err_low) ring_err_low = ring_err_last;
      if (ring_err_last > ring_err_high) ring_err_high = ring_err_last;
      ring_samples++;
    end
    ring_state_q = state;
  end
end

task automatic ring_watch_begin(int rail);
  ring_rail        = rail;
  ring_clear_cycle = cycle_count;
  ring_started     = 1'b0;
  ring_regulating  = 1'b0;
  ring_fault_seen  = 1'b0;
  ring_vset_start  = 0;
  ring_vout_start  = 0.0;
  ring_low         = RESTART_NO_MIN;
  ring_high        = -RESTART_NO_MIN;
  ring_reg_low     = RESTART_NO_MIN;
  ring_reg_high    = -RESTART_NO_MIN;
  ring_il_low      = RESTART_NO_MIN;
  ring_il_high     = -RESTART_NO_MIN;
  ring_err_last    = 0;
  ring_err_low     = 1000;
  ring_err_high    = -1000;
  ring_samples     = 0;
  ring_state_q     = rail_state(rail);
  ring_on          = 1'b1;
endtask

function automatic real ring_us(longint cycles);
  return 1.0e-3 * real'(cycles) * 3.125;
endfunction

task automatic run_ring_deep_clear(int rail, string name);
  logic [31:0] data;
  logic [5:0]  mask;
  int          other;
  int          mv;
  real         target;
  real         other_volts;
  real         v_prev;
  real         v_trough;
  real         v_clear;
  real         il_sum;
  longint      crowbar_cycle;
  longint      trough_cycle;
  longint      limit;
  longint      next_trace;

  other  = 1 - rail;
  mv     = (RAILS == 2) ? RING_MV[rail] : RING_MV[0];
  target = 1.0e-3 * real'(mv);
  mask   = prot_rail_mask(rail);

  // Rails regulating at their usual set points
  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  set_load(rail, RING_LOAD_A);
  if (RAILS == 2) begin
    other_volts = 1.0e-3 * real'(RING_MV[other]);
    set_load(other, RING_OTHER_AMPS[other]);
    two_enable(rail, mv);
    two_enable(other, RING_MV[other]);
    two_wait_regulate(2'b11, RING_MV[1]);
  end else begin
    start_rail(0, mv);
  end
  wait_periods(LOOP_SETTLE);

  // Overvoltage and crowbar
  wait_cycles($urandom_range(0, BVR_PERIOD_CYCLES - 1));
  crowbar_cycle = cycle_count;
  u_plant.precharge(rail, u_plant.vout[rail] + RING_STEP_V);
  vout_window_clear();
  prot_wait_state(rail, BVR_RAIL_FAULT, 4, name);
  apb_read(two_fault_reg(rail), data);
  tb_check(data == (32'd1 << BVR_FLT_OV), $sformatf("%s: FAULT%0d reads 0x%02h after the lift",
                                                    name, rail, data));

  // Follow the ring to its most negative point
  limit  = cycle_count + longint'(RING_TROUGH_PERIODS) * BVR_PERIOD_CYCLES;
  v_prev = u_plant.vout[rail];
  forever begin
    @(posedge clk);
    if (u_plant.vout[rail] < 0.0 && u_plant.vout[rail] > v_prev) break;
    v_prev = u_plant.vout[rail];
    if (cycle_count > limit)
      tb_fail($sformatf("%s: output still falling at %.4f V after %0d periods", name, v_prev,
                        RING_TROUGH_PERIODS));
  end
  trough_cycle = cycle_count;
  v_trough     = v_prev;
  il_sum       = 0.0;
  for (int p = 0; p < 6; p++) if (u_plant.rail_of[p] == rail) il_sum += u_plant.il[p];
  tb_check(rail_state(rail) == BVR_RAIL_FAULT && (bvr_gate_ls_o & mask) == mask &&
           (bvr_gate_hs_o & mask) == '0,
           $sformatf("%s: crowbar not held at the bottom of the ring", name));

  // Clear at the bottom
  ring_watch_begin(rail);
  apb_write(two_fault_reg(rail), 32'd1 << BVR_FLT_OV);
  apb_write(BVR_REG_IRQ_STATUS, 32'd1 << rail);
  v_clear = u_plant.vout[rail];
  apb_read(two_fault_reg(rail), data);
  tb_check(data == 32'd0, $sformatf("%s: FAULT%0d reads 0x%02h after the clear", name, rail, data));

  // Soft start and REGULATE, with a trace while the rail waits
  limit      = ring_clear_cycle + (longint'(mv) + longint'(RING_START_MARGIN)) * BVR_PERIOD_CYCLES;
  next_trace = cycle_count + RING_TRACE_PERIODS * BVR_PERIOD_CYCLES;
  while (!ring_regulating && !ring_fault_seen && cycle_count < limit) begin
    @(posedge clk);
    if (cycle_count >= next_trace) begin
      next_trace += RING_TRACE_PERIODS * BVR_PERIOD_CYCLES;
      $display("[%0d] %s: state %0d, set point %0d mV, output %.4f V, last error %0d codes",
               cycle_count, name, rail_state(rail), bvr_vset_code_o[rail*10+:10],
               u_plant.vout[rail], ring_err_last);
    end
  end
  if (ring_regulating) wait_periods(RESTART_HOLD);
  ring_on = 1'b0;

  $display("RESULT %s: crowbar from %.4f V, lowest output %.4f V %.2f us after the lift, rail current %.2f A there",
           name, target + RING_STEP_V, v_trough, ring_us(trough_cycle - crowbar_cycle), il_sum);
  $display("RESULT %s: output %.4f V at the clear, error %0d to %0d codes over %0d samples from the clear",
           name, v_clear, ring_err_low, ring_err_high, ring_samples);
  if (ring_started)
    $display("RESULT %s: soft start %.2f us after the clear from %0d mV with the output at %.4f V",
             name, ring_us(ring_start_cycle - ring_clear_cycle), ring_vset_start, ring_vout_start);
  else
    $display("RESULT %s: no soft start in %0d periods, output %.4f V, set point %0d mV, state %0d",
             name, mv + RING_START_MARGIN, u_plant.vout[rail], bvr_vset_code_o[rail*10+:10],
             rail_state(rail));
  if (ring_regulating)
    $display("RESULT %s: REGULATE %.2f us after the clear, output %.4f to %.4f V from then on",
             name, ring_us(ring_regulate_cycle - ring_clear_cycle), ring_reg_low, ring_reg_high);
  $display("RESULT %s: output %.4f to %.4f V and phase current %.2f to %.2f A from the clear",
           name, ring_low, ring_high, ring_il_low, ring_il_high);

  tb_check(ring_started, $sformatf("%s: soft start never began after the clear", name));
  tb_check(!ring_fault_seen, $sformatf("%s: rail faulted again in the restart", name));
  tb_check(ring_regulating, $sformatf("%s: REGULATE never reached", name));
  tb_check(ring_reg_low >= target - RING_BAND_V && ring_reg_high <= target + RING_BAND_V,
           $sformatf("%s: output %.4f to %.4f V from REGULATE, outside %.0f mV of %.3f V", name,
                     ring_reg_low, ring_reg_high, 1.0e3 * RING_BAND_V, target));
  check_no_fault(rail, name);
  if (RAILS == 2) begin
    $display("RESULT %s: rail %0d at %.4f to %.4f V from the lift", name, other, vout_low[other],
             vout_high[other]);
    tb_check(vout_low[other] > other_volts - LOOP_BAND_V &&
             vout_high[other] < other_volts + LOOP_BAND_V,
             $sformatf("%s: rail %0d output %.4f to %.4f V", name, other, vout_low[other],
                       vout_high[other]));
    check_no_fault(other, name);
  end
endtask

task automatic test_ov_ring_deep_clear();
  run_ring_deep_clear(0, "ov_ring_deep_clear");
endtask

task automatic test_ov_ring_deep_clear_b();
  run_ring_deep_clear(1, "ov_ring_deep_clear_b");
endtask

// -----------------------------------------------------------------------------
// Overcurrent cut before a skipped late start
// -----------------------------------------------------------------------------
// Two phases regulate at 10 A and FORCE_N then adds the other four, which
// moves phase 1 from 5,120 to 1,707 ticks. The error sample before its last
// cycle on the old offset and the one before its delayed cycle are answered
// low, so both cycles run at UMAX, raised to 8,300 ticks. The delayed start
// then comes after the LS-on edge of the old cycle, and the start after it
// is late again and skipped. A 90 A load step in between takes up the
// current of the forced cycles, which would otherwise lift the output into
// OV. The pre-start samples of those cycles reach about 43 A, so OC_LIMIT is
// raised to 50 A to keep natural cuts out of the case.
//
// The cut variant answers the pre-start sample of the skipped start above
// OC_LIMIT. The cut finds the delayed cycle in HS_ON, so its LS-on edge moves
// early enough for the next start to run on time at the raised duty, and the
// rail later crowbars on OV. Only the cut, the starts around it and the
// offset are checked there.
localparam int     LATE_PHASE        = 1;
localparam int     LATE_MV           = 800;
localparam real    LATE_BASE_A       = 10.0;
localparam real    LATE_STEP_A       = 90.0;
localparam int     LATE_STEP_CNT     = 250;
localparam int     LATE_UMAX         = 8300;
localparam int     LATE_OC_LIMIT     = 500;
localparam int     LATE_ERR_OLD      = -20;
localparam int     LATE_ERR_NEW      = -60;
localparam int     LATE_ERR_REQ_OLD  = 112;
localparam int     LATE_ERR_REQ_NEW  = 58;
localparam int     LATE_WRITE_CNT    = 250;
localparam int     LATE_FROM_N       = 2;
localparam int     LATE_TO_N         = 6;
localparam int     LATE_SETTLE       = 300;
localparam int     LATE_OC_CODE      = 511;
localparam int     LATE_CUT_READ_CNT = 8;
localparam int     LATE_AFTER        = 60;
localparam longint LATE_BOUND        = 971;
localparam longint LATE_LS_MIN       = 32 + 64'(BVR_RST_MIN_PULSE);
localparam longint LATE_OFFSET_OLD   = 5120;
localparam longint LATE_OFFSET_NEW   = 1707;
localparam longint LATE_PERIOD       = 64'(BVR_PERIOD_TICKS);
localparam longint LATE_TICK_CYC     = 64'(BVR_TICKS_PER_CYC);
localparam longint LATE_NONE         = -64'sd1;

// Edge record of phase 1, in absolute ticks, and its converter traffic
localparam int LATE_Q_START  = 0;
localparam int LATE_Q_LS_ON  = 1;
localparam int LATE_Q_HS_ON  = 2;
localparam int LATE_Q_HS_OFF = 3;

bit         late_rec;
logic       late_hs_q;
logic       late_ls_q;
logic [5:0] late_phase_on_q;
longint     late_starts[$];
longint     late_ls_on[$];
longint     late_hs_on[$];
longint     late_hs_off[$];
longint     late_req[$];
longint     late_vld[$];
longint     late_set_change;

initial late_rec = 1'b0;

always @(posedge clk) begin
  if (late_rec) begin
    longint base;
    base = LATE_TICK_CYC * cycle_count;
    if (late_ls_q && !bvr_gate_ls_o[LATE_PHASE])
      late_starts.push_back(base + longint'(bvr_fine_ls_o[LATE_PHASE*5+:5]));
    if (!late_ls_q && bvr_gate_ls_o[LATE_PHASE])
      late_ls_on.push_back(base + longint'(bvr_fine_ls_o[LATE_PHASE*5+:5]));
    if (!late_hs_q && bvr_gate_hs_o[LATE_PHASE])
      late_hs_on.push_back(base + longint'(bvr_fine_hs_o[LATE_PHASE*5+:5]));
    if (late_hs_q && !bvr_gate_hs_o[LATE_PHASE])
      late_hs_off.push_back(base + longint'(bvr_fine_hs_o[LATE_PHASE*5+:5]));
    if (bvr_iph_req_o[LATE_PHASE]) late_req.push_back(cycle_count);
    if (bvr_iph_vld_i[LATE_PHASE]) late_vld.push_back(cycle_count);
    if (u_dut.bvr_seq_phase_on != late_phase_on_q && late_set_change == LATE_NONE)
      late_set_change = cycle_count;
  end
  late_hs_q       = bvr_gate_hs_o[LATE_PHASE];
  late_ls_q       = bvr_gate_ls_o[LATE_PHASE];
  late_phase_on_q = u_dut.bvr_seq_phase_on;
end

bit late_trace;
initial late_trace = $test$plusargs("LATE_TRACE");

always @(posedge clk) begin
  if (late_rec && late_trace) begin
    if (bvr_gate_ls_o[LATE_PHASE] != late_ls_q || bvr_gate_hs_o[LATE_PHASE] != late_hs_q ||
        u_dut.bvr_dpwm_period === 1'b1)
      $display("[%0d] late cnt %0d hs %0d ls %0d fine %0d/%0d duty %0d n %0d vout %.4f il %.1f %.1f %.1f",
               cycle_count, u_dut.bvr_dpwm_cnt, bvr_gate_hs_o[LATE_PHASE],
               bvr_gate_ls_o[LATE_PHASE], bvr_fine_hs_o[LATE_PHASE*5+:5],
               bvr_fine_ls_o[LATE_PHASE*5+:5], u_dut.bvr_comp_duty[13:0],
               u_dut.bvr_seq_nactive[2:0], u_plant.vout[0], u_plant.il[0], u_plant.il[1],
               u_plant.il[2]);
    if (bvr_iph_vld_i[LATE_PHASE])
      $display("[%0d] late cnt %0d phase current code %0d", cycle_count, u_dut.bvr_dpwm_cnt,
               $signed(bvr_iph_data_i[LATE_PHASE*10+:10]));
  end
end

function automatic longint late_pick(int which, int i);
  case (which)
    LATE_Q_START:  return late_starts[i];
    LATE_Q_LS_ON:  return late_ls_on[i];
    LATE_Q_HS_ON:  return late_hs_on[i];
    default:       return late_hs_off[i];
  endcase
endfunction

function automatic int late_size(int which);
  case (which)
    LATE_Q_START:  return late_starts.size();
    LATE_Q_LS_ON:  return late_ls_on.size();
    LATE_Q_HS_ON:  return late_hs_on.size();
    default:       return late_hs_off.size();
  endcase
endfunction

// First edge at or after a tick, and last edge before one
function automatic longint late_first_from(int which, longint tick);
  for (int i = 0; i < late_size(which); i++)
    if (late_pick(which, i) >= tick) return late_pick(which, i);
  return LATE_NONE;
endfunction

function automatic longint late_last_before(int which, longint tick);
  longint found;
  found = LATE_NONE;
  for (int i = 0; i < late_size(which); i++)
    if (late_pick(which, i) < tick) found = late_pick(which, i);
  return found;
endfunction

// Gate level held through a cycle, from the edges seen up to it
function automatic bit late_level(int on_q, int off_q, longint cycle);
  longint last_on;
  longint last_off;
  last_on  = late_last_before(on_q, LATE_TICK_CYC * (cycle + 1));
  last_off = late_last_before(off_q, LATE_TICK_CYC * (cycle + 1));
  return last_on != LATE_NONE && last_on > last_off;
endfunction

// Ticks after the boundary of the period a tick falls in
function automatic longint late_rel(longint tick, longint boundary_tick);
  return tick - boundary_tick;
endfunction

task automatic late_write_shed(int period, int cnt, int count, string what);
  logic [31:0] data;
  apb_read(rail_reg(0, BVR_RREG_SHED), data);
  data[BVR_SHED_FORCE_N_LSB+:3] = 3'(count);
  data[BVR_SHED_AUTO_LSB]       = 1'b0;
  edge_write_at(period, cnt, rail_reg(0, BVR_RREG_SHED), data, what);
endtask

task automatic run_late_start(bit cut, string name);
  logic [31:0] cuts_before;
  logic [31:0] cuts_after;
  int          write_period;
  int          lag;
  int          change_period;
  int          dt_hl;
  longint      limit;
  longint      b_tick;
  longint      nominal[3];
  longint      prev_start;
  longint      prev_ls_on;
  longint      expect_start;
  longint      start1;
  longint      ls_on1;
  longint      hs_on1;
  longint      next_start;
  longint      after_start;
  longint      skip_to;
  longint      req_cycle;
  longint      vld_cycle;
  longint      cut_cycle;
  longint      on_offset;
  bit          delayed;
  bit          late_again;
  bit          skip_expected;
  logic [31:0] data;

  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  set_load(0, LATE_BASE_A);
  start_rail(0, LATE_MV);
  edge_measure_lag();
  apb_read(BVR_REG_COMP_CLAMP, data);
  data[29:16] = 14'(LATE_UMAX);
  apb_write(BVR_REG_COMP_CLAMP, data);
  apb_read(BVR_REG_PROT_OC, data);
  data[9:0] = 10'(LATE_OC_LIMIT);
  apb_write(BVR_REG_PROT_OC, data);

  // Two phases, and the boundary at which a SHED write changes the set
  write_period = edge_period + 2;
  late_write_shed(write_period, LATE_WRITE_CNT, LATE_FROM_N, name);
  limit = cycle_count + 4 * BVR_PERIOD_CYCLES;
  while (int'(u_dut.bvr_seq_nactive[2:0]) != LATE_FROM_N) begin
    if (cycle_count > limit) tb_fail($sformatf("%s: FORCE_N of %0d not taken", name, LATE_FROM_N));
    @(negedge clk);
  end
  lag = edge_period_now() - write_period;
  $display("[%0d] %s: FORCE_N written at count %0d of period %0d acts in period %0d", cycle_count,
           name, LATE_WRITE_CNT, write_period, write_period + lag);
  if (lag < 1) tb_fail($sformatf("%s: FORCE_N acted before a boundary", name));
  wait_periods(LATE_SETTLE);
  check_no_fault(0, name);
  apb_read(BVR_REG_OC_CNT, cuts_before);

  // Forced samples, load step and add, recorded from the period before
  change_period = edge_period + 3;
  edge_wait_at(change_period - 2, 1, name);
  late_starts.delete();
  late_ls_on.delete();
  late_hs_on.delete();
  late_hs_off.delete();
  late_req.delete();
  late_vld.delete();
  late_set_change = LATE_NONE;
  late_rec        = 1'b1;
  vout_window_clear();
  fork
    begin
      edge_wait_at(change_period - 1, LATE_ERR_REQ_OLD - 1, name);
      u_err_adc.force_code(0, LATE_ERR_OLD, 1);
      edge_wait_at(change_period - 1, LATE_STEP_CNT, name);
      set_load(0, LATE_STEP_A);
      edge_wait_at(change_period, LATE_ERR_REQ_NEW - 1, name);
      u_err_adc.force_code(0, LATE_ERR_NEW, 1);
    end
    late_write_shed(change_period - lag, LATE_WRITE_CNT, LATE_TO_N, name);
  join

  // Pre-start sample of the start after the delayed one
  if (cut) begin
    edge_wait_at(change_period + 1, LATE_CUT_READ_CNT, name);
    apb_read(BVR_REG_OC_CNT, cuts_before);
    edge_wait_at(change_period + 1, int'(LATE_OFFSET_NEW >> 5) - int'(BVR_RST_IPH_LEAD) - 1, name);
    u_iph_adc.force_code(LATE_PHASE, LATE_OC_CODE, 1);
    edge_wait_at(change_period + 1, int'(LATE_OFFSET_NEW >> 5) + LATE_CUT_READ_CNT, name);
    apb_read(BVR_REG_OC_CNT, cuts_after);
    $display("RESULT %s: %0d overcurrent cuts counted around the forced sample", name,
             int'(cuts_after[15:0]) - int'(cuts_before[15:0]));
    tb_check(int'(cuts_after[15:0]) - int'(cuts_before[15:0]) == 1,
             $sformatf("%s: %0d cuts counted around the forced sample", name,
                       int'(cuts_after[15:0]) - int'(cuts_before[15:0])));
  end
  edge_wait_at(change_period + 4, 1, name);
  late_rec = 1'b0;
  dt_hl    = int'(u_dut.bvr_opt_dt_hl[LATE_PHASE*8+:8]);

  // Nominal starts on the new offset
  b_tick     = LATE_TICK_CYC * edge_boundary_list[change_period-1];
  nominal[0] = b_tick + LATE_OFFSET_NEW;
  nominal[1] = nominal[0] + LATE_PERIOD;
  nominal[2] = nominal[1] + LATE_PERIOD;
  tb_check(late_set_change >= edge_boundary_list[change_period-1] - 1 &&
           late_set_change <= edge_boundary_list[change_period-1] + 3,
           $sformatf("%s: phase set changed in cycle %0d, boundary in cycle %0d", name,
                     late_set_change, edge_boundary_list[change_period-1]));

  // Last cycle on the old offset, and the first start after the change
  prev_start = late_last_before(LATE_Q_START, nominal[0]);
  prev_ls_on = late_first_from(LATE_Q_LS_ON, prev_start + 1);
  hs_on1     = late_first_from(LATE_Q_HS_ON, prev_start + 1);
  $display("RESULT %s: last start on the old offset at %0d ticks, HS %0d ticks, LS on at %0d ticks after boundary %0d",
           name, late_rel(prev_start, b_tick - LATE_PERIOD),
           late_first_from(LATE_Q_HS_OFF, hs_on1) - hs_on1,
           late_rel(prev_ls_on, b_tick - LATE_PERIOD), change_period - 1);
  tb_check(prev_start == b_tick - LATE_PERIOD + LATE_OFFSET_OLD,
           $sformatf("%s: last start before the change at %0d ticks, expected %0d", name,
                     late_rel(prev_start, b_tick - LATE_PERIOD), LATE_OFFSET_OLD));
  delayed = nominal[0] < prev_ls_on + LATE_LS_MIN;
  if (!delayed)
    tb_fail($sformatf("%s: case not reached, LS on at %0d ticks leaves the start at %0d on time",
                      name, late_rel(prev_ls_on, b_tick), LATE_OFFSET_NEW));
  expect_start = prev_ls_on + LATE_LS_MIN - (LATE_OFFSET_NEW % LATE_TICK_CYC);
  expect_start = LATE_TICK_CYC * ((expect_start + LATE_TICK_CYC - 1) / LATE_TICK_CYC) +
                 (LATE_OFFSET_NEW % LATE_TICK_CYC);
  start1 = late_first_from(LATE_Q_START, prev_start + 1);
  ls_on1 = late_first_from(LATE_Q_LS_ON, start1 + 1);
  hs_on1 = late_first_from(LATE_Q_HS_ON, start1 + 1);
  $display("RESULT %s: delayed start at %0d ticks (expected %0d), HS on at %0d, LS on at %0d ticks after boundary %0d",
           name, late_rel(start1, b_tick), late_rel(expect_start, b_tick),
           late_rel(hs_on1, b_tick), late_rel(ls_on1, b_tick), change_period);
  tb_check(start1 == expect_start,
           $sformatf("%s: delayed start at %0d ticks, expected %0d", name, late_rel(start1, b_tick),
                     late_rel(expect_start, b_tick)));

  // The uncut delayed cycle must make the next start late for the case to hold
  late_again = 1'b0;
  if (!cut) begin
    late_again = nominal[1] < ls_on1 + LATE_LS_MIN;
    $display("RESULT %s: delayed cycle HS %0d ticks, LS on %0d ticks before the next nominal start",
             name, late_first_from(LATE_Q_HS_OFF, hs_on1) - hs_on1, nominal[1] - ls_on1);
    if (!late_again)
      tb_fail($sformatf("%s: case not reached, LS on at %0d ticks leaves the next start on time",
                        name, late_rel(ls_on1, b_tick)));
    skip_expected = 1'b1;
  end else begin
    // The forced sample answers the pre-start request of the late start
    req_cycle = LATE_NONE;
    foreach (late_req[i])
      if (late_req[i] == edge_boundary_list[change_period] + (LATE_OFFSET_NEW >> 5) -
                         64'(BVR_RST_IPH_LEAD))
        req_cycle = late_req[i];
    if (req_cycle == LATE_NONE)
      tb_fail($sformatf("%s: no pre-start request at count %0d of period %0d", name,
                        int'(LATE_OFFSET_NEW >> 5) - int'(BVR_RST_IPH_LEAD), change_period + 1));
    vld_cycle = LATE_NONE;
    foreach (late_vld[i]) if (vld_cycle == LATE_NONE && late_vld[i] > req_cycle) vld_cycle = late_vld[i];
    cut_cycle = vld_cycle + 2;
    $display("RESULT %s: forced sample requested in cycle %0d, valid in %0d, cut due in %0d (count %0d)",
             name, req_cycle, vld_cycle, cut_cycle, cut_cycle - edge_boundary_list[change_period]);

    if (late_level(LATE_Q_HS_ON, LATE_Q_HS_OFF, cut_cycle)) begin
      longint hs_off;
      longint ls_on;
      // HS_ON: HS off at once and LS on one DT_HL later, with no skip of
      // its own
      hs_off = late_first_from(LATE_Q_HS_OFF, hs_on1 + 1);
      ls_on  = late_first_from(LATE_Q_LS_ON, hs_off);
      ls_on1 = ls_on;
      $display("RESULT %s: cut in HS_ON, HS %0d ticks, off in cycle %0d, LS on %0d ticks after it, DT_HL %0d",
               name, hs_off - hs_on1, hs_off >>> 5, ls_on - hs_off, dt_hl);
      tb_check((hs_off >>> 5) >= cut_cycle && (hs_off >>> 5) <= cut_cycle + 1 &&
               (hs_off % LATE_TICK_CYC) == 0,
               $sformatf("%s: HS off at tick %0d, cut in cycle %0d", name, hs_off, cut_cycle));
      tb_check(ls_on - hs_off == longint'(dt_hl),
               $sformatf("%s: LS on %0d ticks after the cut HS off, DT_HL is %0d", name,
                         ls_on - hs_off, dt_hl));
      late_again    = nominal[1] < ls_on + LATE_LS_MIN;
      skip_expected = late_again;
    end else if (late_level(LATE_Q_LS_ON, LATE_Q_START, cut_cycle) &&
                 late_last_before(LATE_Q_LS_ON, LATE_TICK_CYC * (cut_cycle + 1)) > start1) begin
      // LS_ON after the LS-on edge: the skipped start serves the cut too
      $display("RESULT %s: cut in LS_ON after the LS-on edge", name);
      skip_expected = 1'b1;
    end else begin
      tb_fail($sformatf("%s: cut in cycle %0d found phase %0d between HS off and LS on", name,
                        cut_cycle, LATE_PHASE));
    end
  end

  // Next starts
  next_start  = late_first_from(LATE_Q_START, start1 + 1);
  skip_to     = skip_expected ? nominal[2] : nominal[1];
  after_start = late_first_from(LATE_Q_HS_ON, hs_on1 + 1);
  $display("RESULT %s: next start at %0d ticks after boundary %0d, expected %0d (%s)", name,
           late_rel(next_start, b_tick + LATE_PERIOD), change_period + 1,
           late_rel(skip_to, b_tick + LATE_PERIOD), skip_expected ? "skipped" : "on time");
  tb_check(next_start == skip_to,
           $sformatf("%s: start after the delayed one at %0d ticks after boundary %0d, expected %0d",
                     name, late_rel(next_start, b_tick + LATE_PERIOD), change_period + 1,
                     late_rel(skip_to, b_tick + LATE_PERIOD)));
  tb_check(after_start > next_start,
           $sformatf("%s: HS pulse at %0d ticks before the start after the delayed one", name,
                     late_rel(after_start, b_tick)));

  // First start on the new offset
  on_offset = (next_start == skip_to) ? next_start : LATE_NONE;
  if (on_offset != LATE_NONE) begin
    $display("RESULT %s: on the new offset %0d cycles after the phase-set change", name,
             (on_offset >>> 5) - late_set_change);
    tb_check((on_offset >>> 5) - late_set_change <= LATE_BOUND,
             $sformatf("%s: first start on the new offset %0d cycles after the change", name,
                       (on_offset >>> 5) - late_set_change));
  end

  // No cut, and the rail carries on
  wait_periods(LATE_AFTER);
  if (cut) begin
    apb_read(BVR_REG_FAULT0, data);
    $display("RESULT %s: output %.4f to %.4f V, FAULT0 0x%02h, state %0d %0d periods later", name,
             vout_low[0], vout_high[0], data, rail_state(0), LATE_AFTER);
  end else begin
    apb_read(BVR_REG_OC_CNT, cuts_after);
    $display("RESULT %s: %0d overcurrent cuts, output %.4f to %.4f V", name,
             int'(cuts_after[15:0]) - int'(cuts_before[15:0]), vout_low[0], vout_high[0]);
    tb_check(cuts_after[15:0] == cuts_before[15:0],
             $sformatf("%s: %0d overcurrent cuts", name,
                       int'(cuts_after[15:0]) - int'(cuts_before[15:0])));
    check_no_fault(0, name);
  end
endtask

task automatic test_late_start_ref();
  run_late_start(1'b0, "late_start_ref");
endtask

task automatic test_oc_cut_late_start();
  run_late_start(1'b1, "oc_cut_late_start");
endtask

// -----------------------------------------------------------------------------
// Rail-B register writes on the period boundary
// -----------------------------------------------------------------------------
// Each write is made twice, once completing in the last cycle of a period and
// once in the boundary cycle. The first goes live at the next boundary and the
// second one period later, so every effect must come exactly one period later
// relative to the write.
localparam int  RACE_B_MV_A     = 800;
localparam int  RACE_B_MV_B     = 1000;
localparam real RACE_B_AMPS[2]  = '{15.0, 8.0};
localparam int  RACE_B_SETTLE   = 100;
localparam int  RACE_B_STEP_MV  = 10;
localparam int  RACE_B_LAST_CNT = BVR_PERIOD_CYCLES - 1;
localparam int  RACE_B_READ_CNT = 150;
localparam int  RACE_B_SHED_PH  = 5;

// Changes of the rail-B code and active count, rail-A changes counted
bit         race_b_on;
logic [9:0] race_b_code_q;
logic [9:0] race_a_code_q;
logic [2:0] race_b_n_q;
logic [2:0] race_a_n_q;
longint     race_b_code_cycle[$];
int         race_b_code_value[$];
longint     race_b_n_cycle[$];
int         race_b_n_value[$];
int         race_a_changes;
int         race_b_hs_cycles;

initial race_b_on = 1'b0;

always @(posedge clk) begin
  if (race_b_on) begin
    if (bvr_vset_code_o[(RAILS-1)*10+:10] != race_b_code_q) begin
      race_b_code_cycle.push_back(cycle_count);
      race_b_code_value.push_back(int'(bvr_vset_code_o[(RAILS-1)*10+:10]));
    end
    if (u_dut.bvr_seq_nactive[(RAILS-1)*3+:3] != race_b_n_q) begin
      race_b_n_cycle.push_back(cycle_count);
      race_b_n_value.push_back(int'(u_dut.bvr_seq_nactive[(RAILS-1)*3+:3]));
    end
    if (bvr_vset_code_o[9:0] != race_a_code_q || u_dut.bvr_seq_nactive[2:0] != race_a_n_q)
      race_a_changes++;
    if (bvr_gate_hs_o[RACE_B_SHED_PH]) race_b_hs_cycles++;
  end
  race_b_code_q = bvr_vset_code_o[(RAILS-1)*10+:10];
  race_a_code_q = bvr_vset_code_o[9:0];
  race_b_n_q    = u_dut.bvr_seq_nactive[(RAILS-1)*3+:3];
  race_a_n_q    = u_dut.bvr_seq_nactive[2:0];
end

task automatic race_b_start(string name);
  set_load(0, RACE_B_AMPS[0]);
  set_load(1, RACE_B_AMPS[1]);
  two_start(RACE_B_MV_A, RACE_B_MV_B);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  wait_periods(RACE_B_SETTLE);
  edge_measure_lag();
  race_b_code_cycle.delete();
  race_b_code_value.delete();
  race_b_n_cycle.delete();
  race_b_n_value.delete();
  race_a_changes = 0;
  race_b_on      = 1'b1;
endtask

task automatic race_b_finish(string name);
  race_b_on = 1'b0;
  tb_check(race_a_changes == 0,
           $sformatf("%s: rail A code or count moved %0d times", name, race_a_changes));
  for (int r = 0; r < 2; r++) check_no_fault(r, name);
endtask

task automatic race_b_pending(bit expected, string what);
  logic [31:0] data;
  apb_read(BVR_REG_STATUS, data);
  tb_check(data[BVR_STATUS_UPDATE_PENDING] == expected,
           $sformatf("%s: UPDATE_PENDING reads %0d", what, data[BVR_STATUS_UPDATE_PENDING]));
endtask

// First change of a recorded value from an index on, or -1
function automatic longint race_b_first(bit count_list, int from);
  if (count_list) return (race_b_n_cycle.size() > from) ? race_b_n_cycle[from] : LATE_NONE;
  return (race_b_code_cycle.size() > from) ? race_b_code_cycle[from] : LATE_NONE;
endfunction

// One write completing in the last cycle of period p and one completing in
// the boundary cycle of period q. Returns the cycles from the boundary at
// which each went live to its first effect.
task automatic race_b_pair(bit count_list, logic [11:0] addr, logic [31:0] first_word,
                           logic [31:0] second_word, int wait_periods_after, string name,
                           output longint delay_last, output longint delay_boundary);
  int     period;
  int     from;
  longint live;
  longint seen;

  // Last cycle of a period: live at the next boundary
  period = edge_period + 2;
  from   = count_list ? race_b_n_cycle.size() : race_b_code_cycle.size();
  edge_write_at(period, RACE_B_LAST_CNT, addr, first_word, name);
  edge_wait_at(period + 1, RACE_B_READ_CNT, name);
  live = edge_boundary_list[period];
  seen = race_b_first(count_list, from);
  tb_check(seen == LATE_NONE || seen >= live,
           $sformatf("%s: write in the last cycle acts in cycle %0d, before the boundary in %0d",
                     name, seen, live));
  wait_periods(wait_periods_after);
  seen       = race_b_first(count_list, from);
  delay_last = (seen == LATE_NONE) ? LATE_NONE : seen - live;
  $display("RESULT %s: write at count %0d of period %0d, first effect %0d cycles after boundary %0d",
           name, RACE_B_LAST_CNT, period, delay_last, period + 1);

  // Boundary cycle: pending through the period, live at the next boundary
  period = edge_period + 2;
  from   = count_list ? race_b_n_cycle.size() : race_b_code_cycle.size();
  edge_write_at(period, 0, addr, second_word, name);
  edge_wait_at(period, RACE_B_READ_CNT, name);
  race_b_pending(1'b1, $sformatf("%s: after the write in the boundary cycle", name));
  edge_wait_at(period + 1, RACE_B_READ_CNT, name);
  race_b_pending(1'b0, $sformatf("%s: a period after the write in the boundary cycle", name));
  live = edge_boundary_list[period];
  seen = race_b_first(count_list, from);
  tb_check(seen == LATE_NONE || seen >= live,
           $sformatf("%s: write in the boundary cycle acts in cycle %0d, before the next boundary in %0d",
                     name, seen, live));
  wait_periods(wait_periods_after);
  seen           = race_b_first(count_list, from);
  delay_boundary = (seen == LATE_NONE) ? LATE_NONE : seen - live;
  $display("RESULT %s: write at count 0 of period %0d, first effect %0d cycles after boundary %0d",
           name, period, delay_boundary, period + 1);

  tb_check(delay_last != LATE_NONE && delay_boundary != LATE_NONE,
           $sformatf("%s: a write had no effect", name));
  tb_check(delay_last == delay_boundary,
           $sformatf("%s: effects %0d and %0d cycles after the boundary at which each went live",
                     name, delay_last, delay_boundary));
endtask

// VSET: the code follows TARGET at the slew from the boundary on
task automatic test_race_vset_b();
  string       name = "race_vset_b";
  logic [31:0] word;
  logic [31:0] down;
  logic [31:0] data;
  longint      delay_last;
  longint      delay_boundary;
  int          slew;

  race_b_start(name);
  apb_read(rail_reg(1, BVR_RREG_VSET), word);
  slew = (word[BVR_VSET_SLEW_LSB+:8] == 0) ? 1 : int'(word[BVR_VSET_SLEW_LSB+:8]);
  down = word;
  down[BVR_VSET_TARGET_LSB+:10] = 10'(RACE_B_MV_B - RACE_B_STEP_MV);
  race_b_pair(1'b0, rail_reg(1, BVR_RREG_VSET), down, word, (RACE_B_STEP_MV + 4) * slew, name,
              delay_last, delay_boundary);
  apb_read(rail_reg(1, BVR_RREG_VSET), data);
  tb_check(data == word, $sformatf("%s: VSET reads 0x%08h", name, data));
  tb_check(delay_last >= 0 && delay_last <= (longint'(slew) + 1) * BVR_PERIOD_CYCLES,
           $sformatf("%s: first step %0d cycles after the boundary", name, delay_last));

  // Ten 1 mV steps each way
  tb_check(race_b_code_value.size() == 2 * RACE_B_STEP_MV,
           $sformatf("%s: %0d code changes for two %0d mV moves", name, race_b_code_value.size(),
                     RACE_B_STEP_MV));
  foreach (race_b_code_value[i]) begin
    int expected;
    expected = (i < RACE_B_STEP_MV) ? RACE_B_MV_B - 1 - i : RACE_B_MV_B - 2 * RACE_B_STEP_MV + 1 + i;
    tb_check(race_b_code_value[i] == expected,
             $sformatf("%s: code change %0d to %0d mV, expected %0d", name, i,
                       race_b_code_value[i], expected));
  end
  wait_periods(20);
  tb_check(int'(bvr_vset_code_o[(RAILS-1)*10+:10]) == RACE_B_MV_B,
           $sformatf("%s: rail B code %0d mV", name, bvr_vset_code_o[(RAILS-1)*10+:10]));
  race_b_finish(name);
endtask

// SHED: FORCE_N of rail B down to one phase and back to two
task automatic test_race_shed_b();
  string       name = "race_shed_b";
  logic [31:0] word;
  logic [31:0] one;
  logic [31:0] two;
  longint      delay_last;
  longint      delay_boundary;
  int          cycles;

  race_b_start(name);
  apb_read(rail_reg(1, BVR_RREG_SHED), word);
  one = word;
  one[BVR_SHED_FORCE_N_LSB+:3] = 3'd1;
  one[BVR_SHED_AUTO_LSB]       = 1'b0;
  two = one;
  two[BVR_SHED_FORCE_N_LSB+:3] = 3'd2;
  race_b_pair(1'b1, rail_reg(1, BVR_RREG_SHED), one, two, 20, name, delay_last, delay_boundary);

  tb_check(race_b_n_value.size() == 2 && race_b_n_value[0] == 1 && race_b_n_value[1] == 2,
           $sformatf("%s: %0d count changes, first to %0d", name, race_b_n_value.size(),
                     (race_b_n_value.size() > 0) ? race_b_n_value[0] : -1));

  // The restored phase switches again
  race_b_hs_cycles = 0;
  wait_periods(10);
  cycles = race_b_hs_cycles;
  tb_check(cycles > 0, $sformatf("%s: phase %0d does not switch after the add", name,
                                 RACE_B_SHED_PH));
  wait_periods(LOOP_SETTLE);
  race_b_finish(name);
endtask

// COMMIT: a commit in the boundary cycle arms at the next boundary, and a
// commit in the cycle that arms a pending one is ignored
task automatic race_b_read_commit(int period, int cnt, bit expected, string what);
  logic [31:0] data;
  edge_wait_at(period, cnt, what);
  apb_read(BVR_REG_COMMIT, data);
  tb_check(data[1] == expected, $sformatf("%s: COMMIT bit 1 reads %0d", what, data[1]));
endtask

task automatic race_b_shadow(logic [31:0] words[4], int variant);
  logic [15:0] a[3];
  a[0] = words[1][31:16] << variant;
  a[1] = words[2][15:0] << variant;
  a[2] = words[2][31:16] << variant;
  apb_write(rail_reg(1, BVR_RREG_COEF23), {a[0], words[1][15:0]});
  apb_write(rail_reg(1, BVR_RREG_COEF45), {a[2], a[1]});
  apb_write(rail_reg(1, BVR_RREG_COEF_SHIFT), {27'd0, words[3][4:0] + 5'(variant)});
endtask

task automatic test_race_commit_b();
  string       name = "race_commit_b";
  logic [31:0] words[4];
  int          switches;
  int          checked;
  int          period;

  if (!u_dut.u_comp_ref.enabled) tb_fail($sformatf("%s needs +COMP_REF", name));
  race_b_start(name);
  for (int i = 0; i < 4; i++) apb_read(rail_reg(1, BVR_RREG_COEF01) + 12'(4 * i), words[i]);
  switches = u_dut.u_comp_ref.bank_switches;
  checked  = u_dut.u_comp_ref.checked_cnt;

  // Commit alone in the boundary cycle: still pending late in that period
  race_b_shadow(words, 1);
  period = edge_period + 2;
  edge_write_at(period, 0, BVR_REG_COMMIT, 32'd2, name);
  race_b_read_commit(period, BVR_PERIOD_CYCLES - 40, 1'b1, "commit in the boundary cycle");
  race_b_read_commit(period + 1, BVR_PERIOD_CYCLES - 40, 1'b0,
                     "a period after the commit in the boundary cycle");
  wait_periods(2);
  tb_check(u_dut.u_comp_ref.bank_switches - switches == 1,
           $sformatf("%s: %0d bank switches after the first commit", name,
                     u_dut.u_comp_ref.bank_switches - switches));

  // Pending commit, and a second one in the cycle that arms it
  race_b_shadow(words, 0);
  period = edge_period + 2;
  edge_write_at(period - 1, BVR_PERIOD_CYCLES - 8, BVR_REG_COMMIT, 32'd2, name);
  edge_write_at(period, 0, BVR_REG_COMMIT, 32'd2, name);
  race_b_read_commit(period, BVR_PERIOD_CYCLES - 40, 1'b0, "second commit in the arming cycle");

  // A stray pending commit would copy this bank at the next boundary
  race_b_shadow(words, 1);
  race_b_read_commit(period + 2, BVR_PERIOD_CYCLES - 40, 1'b0, "two periods after the arming");
  wait_periods(4);
  tb_check(u_dut.u_comp_ref.bank_switches - switches == 2,
           $sformatf("%s: %0d bank switches for two copies", name,
                     u_dut.u_comp_ref.bank_switches - switches));
  $display("RESULT %s: %0d bank switches, %0d duty updates compared", name,
           u_dut.u_comp_ref.bank_switches - switches, u_dut.u_comp_ref.checked_cnt - checked);
  race_b_shadow(words, 0);
  wait_periods(LOOP_SETTLE);
  race_b_finish(name);
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
if (RAILS == 1) begin : g_edge_6p_tests
  `BVR_TEST(ov_ring_deep_clear)
  `BVR_TEST(late_start_ref)
  `BVR_TEST(oc_cut_late_start)
end

if (RAILS == 2) begin : g_edge_4p2_tests
  `BVR_TEST(ov_ring_deep_clear_b)
  `BVR_TEST(race_vset_b)
  `BVR_TEST(race_shed_b)
  `BVR_TEST(race_commit_b)
end
