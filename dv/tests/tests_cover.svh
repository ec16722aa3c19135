// =============================================================================
// tests_cover.svh : directed tests for verification plan cover points
// =============================================================================

// -----------------------------------------------------------------------------
// Window monitor
// -----------------------------------------------------------------------------
int cover_windows;
int cover_flagged;
bit cover_last_flagged;

initial begin
  cover_windows = 0;
  cover_flagged = 0;
end

always @(posedge clk) begin
  if (u_dut.bvr_pe_win_done === 1'b1) begin
    cover_windows++;
    cover_last_flagged = u_dut.bvr_pe_win_flag;
    if (u_dut.bvr_pe_win_flag === 1'b1) cover_flagged++;
  end
end

function automatic int cover_nactive(int rail);
  return (int'(u_dut.bvr_seq_nactive) >> (3 * rail)) & 'h7;
endfunction

// Two clean windows in a row, within a limit of windows
task automatic cover_wait_clean(int limit, string what);
  int clean;
  int start;
  clean = 0;
  start = cover_windows;
  while (clean < 2) begin
    int seen;
    seen = cover_windows;
    while (cover_windows == seen) @(posedge clk);
    clean = cover_last_flagged ? 0 : clean + 1;
    if (cover_windows - start > limit)
      tb_fail($sformatf("%s: no two clean windows in %0d windows", what, limit));
  end
endtask

// The event must flag one of the next windows
task automatic cover_expect_flag(int windows, string what);
  int flagged;
  int seen;
  flagged = cover_flagged;
  seen    = cover_windows;
  while (cover_windows < seen + windows) @(posedge clk);
  tb_check(cover_flagged > flagged, $sformatf("%s: no window flagged", what));
  $display("[%0d] %s: %0d of %0d windows flagged", cycle_count, what, cover_flagged - flagged,
           windows);
endtask

// Reset between clock edges, gates checked before the next edge
task automatic cover_reset_now(string what);
  logic [31:0] data;
  @(posedge clk);
  #(1000);
  rst_n       = 1'b0;
  rail_en_pin = '0;
  #(10);
  tb_check(bvr_gate_hs_o === 6'd0 && bvr_gate_ls_o === 6'd0,
           $sformatf("%s: gates hs %b ls %b right after reset assertion", what, bvr_gate_hs_o,
                     bvr_gate_ls_o));
  repeat (6) @(negedge clk);
  rst_n = 1'b1;
  apb_read(BVR_REG_ID, data);
  tb_check(data == BVR_ID_VALUE, $sformatf("%s: ID reads 0x%08h after reset", what, data));
  prot_expect_reg(BVR_REG_STATUS, 32'd0, {what, ": STATUS after reset"});
  prot_expect_reg(BVR_REG_FAULT0, 32'd0, {what, ": FAULT0 after reset"});
endtask

// -----------------------------------------------------------------------------
// Every fault cause on rail B, and its phase count shed and added
// -----------------------------------------------------------------------------
// Rail A regulates throughout. Rail B's output is discharged before each
// restart, as in the six-phase fault tests, because restarts into a charged
// output have tests of their own.
task automatic cover_restart_b(int cause, string what);
  logic [31:0] data;
  $display("[%0d] %s: rail B in FAULT, restarting", cycle_count, what);
  wait_periods(2);
  tb_check(rail_state(1) == BVR_RAIL_FAULT, $sformatf("%s: rail B left FAULT before the clear", what));
  discharge_output(1);
  apb_write(BVR_REG_FAULT1, 32'd1 << cause);
  apb_write(BVR_REG_IRQ_STATUS, 32'd2);
  apb_read(BVR_REG_FAULT1, data);
  tb_check(data == 32'd0, $sformatf("%s: FAULT1 reads 0x%02h after the clear", what, data));
  wait_periods(2);
  two_wait_regulate(2'b10, 1000);
  set_load(1, 8.0);
  wait_periods(20);
  check_no_fault(0, what);
endtask

task automatic test_cover_faults_b();
  logic [31:0] data;
  longint      start;
  int          rail;

  if (RAILS != 2) tb_fail("cover_faults_b needs the 4+2 build");
  rail = 1;
  u_load.collapse_v[rail] = 0.3;
  set_load(0, 15.0);
  set_load(1, 8.0);
  two_start(800, 1000);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  wait_periods(20);

  // Shed to one phase and add the second back
  set_force_n(1, 1, 1'b0);
  wait_periods(40);
  tb_check(cover_nactive(1) == 1, "rail B not at one phase with FORCE_N = 1");
  set_force_n(1, 2, 1'b0);
  wait_periods(40);
  tb_check(cover_nactive(1) == 2, "rail B not at two phases with FORCE_N = 2");
  set_force_n(1, 0, 1'b0);
  check_no_fault(1, "rail B shed and add");

  // Persistent overcurrent on phase 4
  u_iph_adc.force_code(4, PROT_OC_LIMIT_DA + 60, 1000);
  prot_expect_fault(1, BVR_FLT_OC, 1'b0, 4 * int'(BVR_RST_OC_PERSIST), "rail B persistent OC");
  u_iph_adc.force_code(4, 0, 0);
  cover_restart_b(BVR_FLT_OC, "rail B persistent OC");

  // Undervoltage
  u_err_adc.force_code(rail, PROT_UV_CODE, 1000);
  prot_expect_fault(1, BVR_FLT_UV, 1'b0, 8, "rail B UV");
  u_err_adc.force_code(rail, 0, 0);
  cover_restart_b(BVR_FLT_UV, "rail B UV");

  // Stage fault on phase 5
  inj_stage_fault[5] = 1'b1;
  wait_cycles(6);
  inj_stage_fault[5] = 1'b0;
  prot_expect_fault(1, BVR_FLT_STAGE, 1'b0, 1, "rail B stage fault");
  cover_restart_b(BVR_FLT_STAGE, "rail B stage fault");

  // Error converter stops answering
  u_err_adc.no_answer[rail] = 1'b1;
  prot_expect_fault(1, BVR_FLT_ERR_STALE, 1'b0, 2, "rail B error ADC stale");
  u_err_adc.no_answer[rail] = 1'b0;
  cover_restart_b(BVR_FLT_ERR_STALE, "rail B error ADC stale");

  // Error converter frozen on one nonzero code
  u_err_adc.stuck_code[rail] = PROT_FROZEN_CODE;
  u_err_adc.stuck_en[rail]   = 1'b1;
  start = cycle_count;
  while (rail_state(1) != BVR_RAIL_FAULT) begin
    @(posedge clk);
    if (cycle_count - start > 2000 * PROT_PERIOD) tb_fail("rail B frozen code never shut it down");
  end
  prot_check_fault_gates(1, 1'b0, "rail B error ADC frozen");
  prot_expect_reg(BVR_REG_FAULT1, 32'd1 << BVR_FLT_ERR_FROZEN, "FAULT1 after frozen code");
  u_err_adc.stuck_en[rail] = 1'b0;
  cover_restart_b(BVR_FLT_ERR_FROZEN, "rail B error ADC frozen");

  // Shoot-through with both floors of phase 4 at 205
  apb_write(BVR_REG_FLOOR + 12'd16, 32'h0000_CDCD);
  wait_periods(3);
  prot_expect_reg(BVR_REG_DT_LIVE + 12'd16, 32'hCDCD_CDCD, "DT_LIVE 4 with floors at 205");
  @(negedge clk);
  inj_shoot[4] = 1'b1;
  wait_cycles(3);
  @(negedge clk);
  inj_shoot[4] = 1'b0;
  prot_expect_fault(1, BVR_FLT_SHOOT, 1'b0, 2, "rail B shoot-through at 205");
  apb_write(BVR_REG_FLOOR + 12'd16, 32'h0000_0000);
  cover_restart_b(BVR_FLT_SHOOT, "rail B shoot-through at 205");

  // Overvoltage, crowbar
  u_err_adc.force_code(rail, PROT_OV_CODE, 1000);
  prot_expect_fault(1, BVR_FLT_OV, 1'b1, 4, "rail B OV");
  u_err_adc.force_code(rail, 0, 0);
  cover_restart_b(BVR_FLT_OV, "rail B OV");
  apb_read(BVR_REG_FAULT0, data);
  tb_check(data == 32'd0, $sformatf("FAULT0 reads 0x%02h after rail B faults", data));
endtask

// -----------------------------------------------------------------------------
// OV crowbar with shed phases in OFF
// -----------------------------------------------------------------------------
task automatic test_cover_ov_off();
  logic [5:0] off_mask;
  prot_start(0);
  set_force_n(0, 3, 1'b0);
  wait_periods(40);
  off_mask = '0;
  for (int p = 0; p < 6; p++)
    if (u_dut.bvr_dpwm_state[3*p+:3] == BVR_PH_OFF) off_mask[p] = 1'b1;
  tb_check(off_mask == 6'b111000, $sformatf("phases in OFF %b with FORCE_N = 3", off_mask));

  u_err_adc.force_code(0, PROT_OV_CODE, 1000);
  prot_wait_state(0, BVR_RAIL_FAULT, 4, "OV with shed phases");
  prot_expect_reg(BVR_REG_FAULT0, 32'd1 << BVR_FLT_OV, "FAULT0 after OV with shed phases");
  repeat (4 * BVR_PERIOD_CYCLES) begin
    @(posedge clk);
    if (bvr_gate_hs_o != 6'd0) tb_fail("high side on in the OV crowbar");
  end
  u_err_adc.force_code(0, 0, 0);
  set_force_n(0, 0, 1'b0);
  prot_restart(0, BVR_FLT_OV, "OV with shed phases");
endtask

// -----------------------------------------------------------------------------
// Reset in soft start, in fault and during an estimator group
// -----------------------------------------------------------------------------
task automatic test_cover_resets();
  longint limit;

  reset_dut(8);
  wait_cycles(8);
  prot_enable_rail(0, PROT_MV);
  prot_wait_state(0, BVR_RAIL_SOFT_START, 40, "start before the reset");
  wait_periods(100);
  tb_check(rail_state(0) == BVR_RAIL_SOFT_START, "rail left soft start within 100 periods");
  cover_reset_now("reset in soft start");

  prot_start(0);
  u_err_adc.force_code(0, PROT_OV_CODE, 1000);
  prot_wait_state(0, BVR_RAIL_FAULT, 4, "OV before the reset");
  u_err_adc.force_code(0, 0, 0);
  wait_periods(4);
  cover_reset_now("reset in fault");

  prot_start(0);
  set_load(0, 20.0);
  apb_write(BVR_REG_OPT_SETTLE, 32'd8);
  apb_write(BVR_REG_OPT_CTRL, 32'h4010_0401);
  limit = cycle_count + 4000 * PROT_PERIOD;
  while (u_dut.bvr_pe_busy !== 1'b1) begin
    if (cycle_count > limit) tb_fail("no estimator group started");
    @(posedge clk);
  end
  wait_periods(40);
  cover_reset_now("reset during a group");
  tb_check(u_dut.bvr_pe_busy === 1'b0, "estimator busy after reset");
  set_load(0, 0.0);
endtask

// -----------------------------------------------------------------------------
// Each window-flag source alone
// -----------------------------------------------------------------------------
// Windows are cut to 32 periods. The rail starts with no load, so the steady
// charge current of soft start keeps the load test quiet, and every event is
// preceded by two clean windows.
task automatic test_cover_flag_sources();
  logic [31:0] data;

  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_PE_CFG, 32'h3004_0800);
  start_rail(0, 800);
  wait_periods(64);
  set_load(0, 20.0);
  cover_wait_clean(40, "after the load is applied");

  // Load step within one band and the error band
  set_load(0, 25.0);
  cover_expect_flag(3, "load step 20 to 25 A");
  cover_wait_clean(20, "after the load step");

  // Band threshold moved over the load
  apb_read(rail_reg(0, BVR_RREG_BAND_THR01), data);
  apb_write(rail_reg(0, BVR_RREG_BAND_THR01), {data[31:13], 13'd300});
  cover_expect_flag(3, "band change at a steady load");
  cover_wait_clean(20, "after the band change");

  // Phase count
  set_force_n(0, 5, 1'b0);
  cover_expect_flag(3, "FORCE_N = 5");
  cover_wait_clean(20, "after FORCE_N = 5");

  // Dead-time command and floor
  apb_read(BVR_REG_DT_LIVE + 12'd8, data);
  apb_write(BVR_REG_DT_CMD + 12'd8, {16'd0, data[15:0]});
  cover_expect_flag(3, "DT_CMD write");
  cover_wait_clean(20, "after the DT_CMD write");
  apb_write(BVR_REG_FLOOR + 12'd8, 32'd0);
  cover_expect_flag(3, "FLOOR write");
  cover_wait_clean(20, "after the FLOOR write");

  // Shoot-through flag on phase 2
  @(negedge clk);
  inj_shoot[2] = 1'b1;
  wait_cycles(3);
  @(negedge clk);
  inj_shoot[2] = 1'b0;
  cover_expect_flag(3, "shoot-through flag");
  cover_wait_clean(20, "after the shoot-through flag");

  // Error beyond a band narrowed to zero, on one sample of two codes. A
  // larger forced error makes the loop move the phase currents far enough to
  // trip the load test or a band as well.
  apb_read(rail_reg(0, BVR_RREG_ERR_BAND), data);
  apb_write(rail_reg(0, BVR_RREG_ERR_BAND), 32'd0);
  wait_periods(2);
  u_err_adc.force_code(0, 2, 1);
  cover_expect_flag(2, "error beyond the band");
  apb_write(rail_reg(0, BVR_RREG_ERR_BAND), data);
  cover_wait_clean(20, "after the error");

  // Input-current rejects over REJ_LIMIT: the range is raised above every
  // code for 10 periods
  apb_read(BVR_REG_FE_RANGE + 12'd36, data);
  apb_write(BVR_REG_FE_RANGE + 12'd36, {data[31:16], 16'h0FFF});
  wait_periods(10);
  apb_write(BVR_REG_FE_RANGE + 12'd36, data);
  cover_expect_flag(3, "input-current rejects");
  cover_wait_clean(20, "after the rejects");
  check_no_fault(0, "flag sources");
  set_load(0, 0.0);
endtask

// -----------------------------------------------------------------------------
// Register requests meeting a pooled decision
// -----------------------------------------------------------------------------
// K is set to its largest value, so no pooled test passes and every decision
// runs to its last pair. The load stays in band 0 so that a rail fault cannot
// change the band as well.
int cover_pairs;
int cover_results;

initial begin
  cover_pairs   = 0;
  cover_results = 0;
end

always @(posedge clk) begin
  if (u_dut.bvr_pe_pair_done === 1'b1 && u_dut.bvr_pe_verdict_vld === 1'b1) cover_pairs++;
  if (u_dut.bvr_pe_verdict_vld === 1'b1) cover_results++;
end

task automatic cover_wait_busy(bit busy, string what);
  longint limit;
  limit = cycle_count + 2000 * PROT_PERIOD;
  while (u_dut.bvr_pe_busy !== busy) begin
    if (cycle_count > limit) tb_fail($sformatf("%s: estimator busy never %0d", what, busy));
    @(posedge clk);
  end
endtask

task automatic test_cover_opt_meetings();
  logic [31:0] data;
  logic [31:0] decisions;
  longint      limit;
  int          pairs;
  int          results;

  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_PE_CFG, 32'hFF04_0800);
  apb_write(BVR_REG_OPT_POOL, 32'h0004_1004);
  apb_write(BVR_REG_OPT_SETTLE, 32'd8);
  set_load(0, 10.0);
  start_rail(0, 800);
  wait_periods(64);
  apb_write(BVR_REG_OPT_CTRL, 32'h4010_0401);

  // PE_SUM read with the cycle after the first start as setup cycle
  limit = cycle_count + 2000 * PROT_PERIOD;
  forever begin
    @(negedge clk);
    if (u_dut.bvr_opt_group_start === 1'b1 && u_dut.bvr_opt_group_first === 1'b1) break;
    if (cycle_count > limit) tb_fail("no first start of a decision");
  end
  apb_read(BVR_REG_PE_SUM, data);
  tb_check(data == 32'd0, $sformatf("PE_SUM reads 0x%08h right after the first start", data));

  // PE_CONTRAST going live inside the group
  cover_wait_busy(1'b1, "contrast write");
  apb_read(BVR_REG_PE_CONTRAST, data);
  apb_write(BVR_REG_PE_CONTRAST, data + 32'd1);

  // PAIRS lowered to 1 after two pairs end the decision at its next pair
  apb_read(BVR_REG_OPT_DECISIONS, decisions);
  pairs = cover_pairs;
  limit = cycle_count + 6000 * PROT_PERIOD;
  while (cover_pairs < pairs + 2) begin
    if (cycle_count > limit) tb_fail("two pairs never completed");
    @(posedge clk);
  end
  apb_read(BVR_REG_OPT_DECISIONS, data);
  tb_check(data == decisions, "decision ended before PAIRS was lowered");
  apb_write(BVR_REG_OPT_POOL, 32'h0004_1001);
  pairs = cover_pairs;
  while (cover_pairs == pairs) begin
    if (cycle_count > limit) tb_fail("no pair after PAIRS was lowered");
    @(posedge clk);
  end
  wait_cycles(8);
  apb_read(BVR_REG_OPT_DECISIONS, data);
  tb_check(data == decisions + 32'd1,
           $sformatf("OPT_DECISIONS %0d after the pair that followed PAIRS = 1, expected %0d", data,
                     decisions + 32'd1));
  apb_write(BVR_REG_OPT_POOL, 32'h0004_1004);

  // OPT_EN cleared so that it goes live at the boundary that ends W4. The
  // write is made in the last period of W4, and no result may follow.
  wait_periods(2);
  cover_wait_busy(1'b1, "OPT_EN clear");
  limit = cycle_count + 2000 * PROT_PERIOD;
  while (!(u_dut.u_pwrest.seq_q == 2'd3 && u_dut.u_pwrest.win_q == 2'd3 &&
           u_dut.u_pwrest.count_q == 10'd31 && u_dut.bvr_dpwm_cnt > 9'd10 &&
           u_dut.bvr_dpwm_cnt < 9'd200)) begin
    if (cycle_count > limit) tb_fail("never in the last period of W4");
    @(posedge clk);
  end
  results = cover_results;
  apb_write(BVR_REG_OPT_CTRL, 32'h4010_0400);
  wait_periods(4);
  tb_check(cover_results == results, "a group result followed OPT_EN cleared at the end of W4");
  tb_check(u_dut.bvr_pe_busy === 1'b0, "estimator still busy after OPT_EN was cleared");

  // A rail fault in a decision drops it
  apb_write(BVR_REG_OPT_CTRL, 32'h4010_0401);
  cover_wait_busy(1'b1, "rail fault");
  wait_periods(20);
  results = cover_results;
  inj_stage_fault[1] = 1'b1;
  wait_cycles(6);
  inj_stage_fault[1] = 1'b0;
  prot_wait_state(0, BVR_RAIL_FAULT, 2, "stage fault in a decision");
  wait_periods(4);
  tb_check(cover_results == results, "a group result followed the rail fault");
  tb_check(u_dut.bvr_pe_busy === 1'b0, "estimator still busy after the rail fault");
  set_load(0, 0.0);
endtask

// -----------------------------------------------------------------------------
// Shed from two phases to one on the six-phase rail
// -----------------------------------------------------------------------------
task automatic test_cover_shed_two();
  reset_dut(8);
  set_load(0, 4.0);
  start_rail(0, 800);
  wait_periods(100);
  set_force_n(0, 2, 1'b0);
  wait_periods(40);
  tb_check(cover_nactive(0) == 2, $sformatf("FORCE_N = 2 gives N = %0d", cover_nactive(0)));
  check_offsets(0, "FORCE_N = 2");
  set_force_n(0, 1, 1'b0);
  wait_periods(40);
  tb_check(cover_nactive(0) == 1, $sformatf("FORCE_N = 1 after 2 gives N = %0d", cover_nactive(0)));
  check_offsets(0, "FORCE_N = 1 after 2");
  check_band(0, 0.8, LOOP_BAND_V, "one phase after two");
  set_force_n(0, 0, 1'b0);
  wait_periods(40);
  check_offsets(0, "FORCE_N cleared after one");
  check_no_fault(0, "shed from two to one");
endtask

// -----------------------------------------------------------------------------
// Group results as seen at the observation points
// -----------------------------------------------------------------------------
int         cover_result_cnt;
bit         cover_result_flag;
bit         cover_result_pair;
logic [1:0] cover_result_verdict;
int         cover_first_starts;
int         cover_starts;
int         cover_aborts;

initial begin
  cover_result_cnt   = 0;
  cover_first_starts = 0;
  cover_starts       = 0;
  cover_aborts       = 0;
end

always @(posedge clk) begin
  if (rst_n === 1'b1 && u_dut.bvr_pe_verdict_vld === 1'b1) begin
    cover_result_flag    = u_dut.bvr_pe_group_flag;
    cover_result_pair    = u_dut.bvr_pe_pair_done;
    cover_result_verdict = u_dut.bvr_pe_verdict;
    cover_result_cnt++;
  end
  if (rst_n === 1'b1 && u_dut.bvr_opt_group_start === 1'b1) begin
    cover_starts++;
    if (u_dut.bvr_opt_group_first === 1'b1) cover_first_starts++;
  end
  if (rst_n === 1'b1 && u_dut.bvr_opt_group_abort === 1'b1) cover_aborts++;
end

// Next group result, returned in the cycle after it
task automatic cover_next_result(int max_periods, string what);
  int     seen;
  longint limit;
  seen  = cover_result_cnt;
  limit = cycle_count + longint'(max_periods) * BVR_PERIOD_CYCLES;
  while (cover_result_cnt == seen) begin
    if (cycle_count > limit) tb_fail($sformatf("%s: no group result in %0d periods", what, max_periods));
    @(posedge clk);
  end
  $display("[%0d] %s: group result, flag %0d, pair %0d, verdict %0d", cycle_count, what,
           cover_result_flag, cover_result_pair, cover_result_verdict);
endtask

// Next result that completes a pair
task automatic cover_next_pair(int max_periods, string what);
  longint limit;
  limit = cycle_count + longint'(max_periods) * BVR_PERIOD_CYCLES;
  do begin
    cover_next_result(int'((limit - cycle_count) / longint'(BVR_PERIOD_CYCLES)) + 1, what);
  end while (!cover_result_pair);
endtask

// Rail at 0.8 V with every edge and floor written, under the reference model
task automatic cover_opt_setup(string name, real amps, int lh, int hl);
  int values_lh[6];
  int values_hl[6];
  int floors[6];
  pool_require_model(name);
  opt_status_clear(cycle_count);
  dist_start(amps);
  dist_read_config();
  opt_readback();
  wait_periods(OPT_START_SETTLE);
  for (int p = 0; p < 6; p++) begin
    values_lh[p] = lh;
    values_hl[p] = hl;
    floors[p]    = 0;
  end
  dist_set_edges(values_lh, values_hl, floors, floors);
endtask

task automatic cover_write_k(int k);
  logic [31:0] data;
  apb_read(BVR_REG_PE_CFG, data);
  data[BVR_PE_K_LSB+:8] = 8'(k);
  apb_write(BVR_REG_PE_CFG, data);
endtask

// Every edge of the common-mode groups still at its A value
task automatic cover_check_edges(string name, int lh, int hl);
  for (int p = 0; p < 6; p++)
    tb_check(dist_live_of(p, 1'b0) == lh && dist_live_of(p, 1'b1) == hl,
             $sformatf("%s: phase %0d at %0d/%0d, A is %0d/%0d", name, p, dist_live_of(p, 1'b0),
                       dist_live_of(p, 1'b1), lh, hl));
endtask

// -----------------------------------------------------------------------------
// A-better verdict on the last pair of a decision
// -----------------------------------------------------------------------------
// At 2 A every edge is zero-voltage switched with a transition of 3 to 4 ns,
// so B at 20 ticks costs about 20 mW over A at 44 ticks, several sigma per
// group. K at its largest value keeps the first pair inconclusive, and K is
// restored before the second pair completes, so that pair decides.
task automatic test_cover_a_better_last();
  localparam real AMPS  = 2.0;
  localparam int  VALUE = 44;
  localparam int  STEP  = 24;
  string       name = "cover_a_better_last";
  logic [31:0] data;
  int          k_reset;

  cover_opt_setup(name, AMPS, VALUE, VALUE);
  k_reset = int'(BVR_RESET_PE_CFG[BVR_PE_K_LSB+:8]);
  cover_write_k(255);
  apb_read(BVR_REG_OPT_POOL, data);
  tb_check(data[BVR_OPT_PAIRS_LSB+:4] == 4'd2, $sformatf("%s: PAIRS reads %0d", name,
                                                         data[BVR_OPT_PAIRS_LSB+:4]));
  dist_opt_enable(STEP, 64, 4);

  cover_next_pair(8 * dist_group_periods(), {name, ", first pair"});
  tb_check(cover_result_verdict == 2'd0,
           $sformatf("%s: first pair gives verdict %0d at K = 255", name, cover_result_verdict));
  apb_read(BVR_REG_OPT_DECISIONS, data);
  tb_check(data[15:0] == 16'd0, $sformatf("%s: decision ended after the first pair", name));
  cover_write_k(k_reset);

  cover_next_pair(8 * dist_group_periods(), {name, ", second pair"});
  $display("RESULT %s: second pair verdict %0d (2 is A better)", name, cover_result_verdict);
  tb_check(cover_result_verdict == 2'd2,
           $sformatf("%s: second pair gives verdict %0d, expected A better", name,
                     cover_result_verdict));
  wait_periods(4);
  apb_read(BVR_REG_OPT_DECISIONS, data);
  tb_check(data[15:0] == 16'd1, $sformatf("%s: OPT_DECISIONS %0d after the second pair", name,
                                          data[15:0]));
  cover_check_edges(name, VALUE, VALUE);
  check_no_fault(0, name);
  pool_finish(name);
endtask

// -----------------------------------------------------------------------------
// Reversal with the step at one tick
// -----------------------------------------------------------------------------
// At 16 A the HL transition takes about 16.7 ticks, so below it each tick
// shorter costs about 5 mW of hard-switching loss. The start step is one
// tick and A is 16 ticks, with B above every part's shoot-through threshold
// (at most 14.8 ticks). Input-current noise is lowered to 0.5 LSB and the
// variance reset value to match, so that one or two pairs decide at K = 3.
task automatic test_cover_reverse_one();
  localparam real AMPS     = 16.0;
  localparam int  VALUE_HL = 16;
  localparam int  VALUE_LH = 40;
  localparam int  VAR_INIT = 800_000;
  string       name = "cover_reverse_one";
  logic [31:0] data;
  real         watts;
  int          pairs;

  u_vi_adc.noise_lsb[1] = 0.5;
  cover_opt_setup(name, AMPS, VALUE_LH, VALUE_HL);
  for (int p = 0; p < 6; p++)
    tb_check(dist_safe_ticks(p) <= VALUE_HL - 1,
             $sformatf("%s: phase %0d shoot-through below %0d ticks", name, p, dist_safe_ticks(p)));
  watts = 0.0;
  for (int p = 0; p < 6; p++)
    watts += u_plant.phase_dt_power(p, VALUE_LH, VALUE_HL - 1, AMPS / 6.0, u_plant.vin, 0.8) -
             u_plant.phase_dt_power(p, VALUE_LH, VALUE_HL, AMPS / 6.0, u_plant.vin, 0.8);
  $display("%s: B costs %.2f mW over A by the loss model", name, 1.0e3 * watts);
  apb_write(BVR_REG_PE_VAR_INIT, VAR_INIT);
  wait_periods(2);
  dist_opt_enable(1, 64, 4);

  pairs = 0;
  do begin
    cover_next_pair(8 * dist_group_periods(), name);
    pairs++;
    wait_cycles(8);
    apb_read(BVR_REG_OPT_DECISIONS, data);
  end while (data[15:0] == 16'd0 && pairs < 4);
  $display("RESULT %s: verdict %0d (2 is A better) at a one-tick step after %0d pairs, OPT_DECISIONS %0d",
           name, cover_result_verdict, pairs, data[15:0]);
  tb_check(cover_result_verdict == 2'd2,
           $sformatf("%s: decision at one tick ends with verdict %0d, expected A better", name,
                     cover_result_verdict));
  wait_periods(4);
  cover_check_edges(name, VALUE_LH, VALUE_HL);
  check_no_fault(0, name);
  pool_finish(name);
endtask

// -----------------------------------------------------------------------------
// Drop between two groups of a decision
// -----------------------------------------------------------------------------
// DT_CMD of phase 0 is written right after the clean result of a decision's
// first group and goes live at the next boundary, before the second group
// starts. The decision is dropped with no abort, and the next start is
// marked first and runs from the written values.
task automatic test_cover_drop_between();
  localparam int VALUE = 180;
  string       name = "cover_drop_between";
  logic [31:0] dec_before;
  logic [31:0] dec_after;
  int          firsts;
  int          starts;
  int          aborts;
  int          windows;
  longint      limit;

  cover_opt_setup(name, 20.0, 205, 205);
  dist_opt_enable();
  do cover_next_result(8 * dist_group_periods(), name);
  while (cover_result_flag || cover_result_pair);
  apb_write(BVR_REG_DT_CMD, {16'd0, 8'(VALUE), 8'(VALUE)});
  apb_read(BVR_REG_OPT_DECISIONS, dec_before);
  firsts = cover_first_starts;
  starts = cover_starts;
  aborts = cover_aborts;

  // The write also flags the monitor window, so the next start waits for a
  // clean one
  windows = 3 * (dist_w + dist_g);
  limit   = cycle_count + longint'(windows) * BVR_PERIOD_CYCLES;
  while (cover_starts == starts) begin
    if (cycle_count > limit) tb_fail($sformatf("%s: no start within three windows of the write", name));
    @(posedge clk);
  end
  wait_cycles(4);
  apb_read(BVR_REG_OPT_DECISIONS, dec_after);
  $display("RESULT %s: next start first %0d, aborts %0d, OPT_DECISIONS %0d to %0d, phase 0 at %0d/%0d",
           name, cover_first_starts - firsts, cover_aborts - aborts, dec_before[15:0], dec_after[15:0],
           dist_live_of(0, 1'b0), dist_live_of(0, 1'b1));
  tb_check(cover_first_starts == firsts + 1, $sformatf("%s: next start not marked first", name));
  tb_check(cover_aborts == aborts, $sformatf("%s: abort pulse between groups", name));
  tb_check(dec_after[15:0] == dec_before[15:0], $sformatf("%s: OPT_DECISIONS moves on the drop", name));
  tb_check(dist_live_of(0, 1'b0) == VALUE && dist_live_of(0, 1'b1) == VALUE,
           $sformatf("%s: phase 0 at %0d/%0d after the write of %0d", name, dist_live_of(0, 1'b0),
                     dist_live_of(0, 1'b1), VALUE));
  cover_next_result(2 * dist_group_periods(), name);
  check_no_fault(0, name);
  pool_finish(name);
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
`define BVR_COVER_TESTS \
  `BVR_TEST(cover_faults_b) \
  `BVR_TEST(cover_ov_off) \
  `BVR_TEST(cover_resets) \
  `BVR_TEST(cover_flag_sources) \
  `BVR_TEST(cover_opt_meetings) \
  `BVR_TEST(cover_shed_two) \
  `BVR_TEST(cover_a_better_last) \
  `BVR_TEST(cover_reverse_one) \
  `BVR_TEST(cover_drop_between)
