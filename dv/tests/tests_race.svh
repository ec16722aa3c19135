// =============================================================================
// tests_race.svh : store, variance and front-end register races
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
localparam real RACE_AMPS      = 30.0;
localparam int  RACE_A         = 80;
localparam int  RACE_STEP      = 16;
localparam int  RACE_WIN       = 0;
localparam int  RACE_SETTLE    = 2;
localparam int  RACE_GROUPS    = 6;
localparam int  RACE_CHANNELS  = 10;

// Channel numbers
localparam int RACE_CH_ERR0 = 0;
localparam int RACE_CH_ERR1 = 1;
localparam int RACE_CH_IPH0 = 2;
localparam int RACE_CH_VIN  = 8;
localparam int RACE_CH_IIN  = 9;

// -----------------------------------------------------------------------------
// Period and store monitor
// -----------------------------------------------------------------------------
// Sampled on the falling edge. After a rising edge race_period is the
// period of the cycle that has just ended.
int          race_period;
logic [47:0] race_lh_q;
logic [47:0] race_hl_q;
int          race_move_period;
int          race_move_cnt;
logic [47:0] race_move_lh;
logic [47:0] race_move_hl;
int          race_verdict_period;
int          race_verdict_cnt;
logic [1:0]  race_verdict_code;
int          race_verdicts;

always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    race_period   = 0;
    race_verdicts = 0;
  end else begin
    if (u_dut.bvr_dpwm_period === 1'b1) race_period++;
    if (u_dut.bvr_opt_dt_lh !== race_lh_q || u_dut.bvr_opt_dt_hl !== race_hl_q) begin
      race_move_period = race_period;
      race_move_cnt    = int'(u_dut.bvr_dpwm_cnt);
      race_move_lh     = u_dut.bvr_opt_dt_lh;
      race_move_hl     = u_dut.bvr_opt_dt_hl;
    end
    if (u_dut.bvr_pe_verdict_vld === 1'b1) begin
      race_verdict_period = race_period;
      race_verdict_cnt    = int'(u_dut.bvr_dpwm_cnt);
      race_verdict_code   = u_dut.bvr_pe_verdict;
      race_verdicts++;
    end
  end
  race_lh_q = u_dut.bvr_opt_dt_lh;
  race_hl_q = u_dut.bvr_opt_dt_hl;
end

// Wait for a count
task automatic race_wait_cnt(int cnt);
  @(posedge clk);
  while (int'(u_dut.bvr_dpwm_cnt) != cnt) @(posedge clk);
endtask

// Wait for a count in a given period
task automatic race_wait_at(int period, int cnt, string what);
  if (race_period > period || (race_period == period && int'(u_dut.bvr_dpwm_cnt) > cnt))
    tb_fail($sformatf("%s: period %0d count %0d has passed", what, period, cnt));
  @(posedge clk);
  while (!(race_period == period && int'(u_dut.bvr_dpwm_cnt) == cnt)) @(posedge clk);
endtask

// An APB write issued on the rising edge that ends cycle c completes in
// cycle c + 2, and the next one takes three more cycles.
function automatic int race_issue_cnt(int complete_cnt);
  return complete_cnt - 2;
endfunction

function automatic int race_byte(logic [47:0] word, int phase);
  return int'(word[phase*8+:8]);
endfunction

function automatic int race_sat205(int value);
  return (value > BVR_DT_MAX) ? BVR_DT_MAX : value;
endfunction

function automatic int race_clamp(int value, int floor);
  int low;
  low = (floor > BVR_DT_HARD_FLOOR) ? floor : BVR_DT_HARD_FLOOR;
  if (value > BVR_DT_MAX) value = BVR_DT_MAX;
  return (value < low) ? low : value;
endfunction

// Live edges and floors of one phase
task automatic race_expect_phase(int phase, int lh, int hl, int floor_lh, int floor_hl,
                                 string what);
  tb_check(race_byte(u_dut.bvr_opt_dt_lh, phase) == lh &&
           race_byte(u_dut.bvr_opt_dt_hl, phase) == hl &&
           race_byte(u_dut.bvr_opt_floor_lh, phase) == floor_lh &&
           race_byte(u_dut.bvr_opt_floor_hl, phase) == floor_hl,
           $sformatf("%s: phase %0d live %0d/%0d floors %0d/%0d, expected %0d/%0d floors %0d/%0d",
                     what, phase, race_byte(u_dut.bvr_opt_dt_lh, phase),
                     race_byte(u_dut.bvr_opt_dt_hl, phase), race_byte(u_dut.bvr_opt_floor_lh, phase),
                     race_byte(u_dut.bvr_opt_floor_hl, phase), lh, hl, floor_lh, floor_hl));
endtask

// -----------------------------------------------------------------------------
// Optimizer setup
// -----------------------------------------------------------------------------
// Short windows (W = 32, G = 2) keep a group at 136 periods. At 205 the
// edges keep their power-on value, because the optimizer reference model
// does not follow DT_CMD writes.
int race_w;
int race_g;
int race_a;

task automatic race_opt_setup(int var_shift, int a_value);
  logic [31:0] data;
  int          lh[6];
  int          hl[6];
  int          floors[6];

  dist_start(RACE_AMPS);
  race_a = a_value;
  for (int p = 0; p < 6; p++) begin
    if (dist_safe_ticks(p) >= a_value - RACE_STEP - 4)
      tb_fail($sformatf("the seed puts phase %0d shoot-through at %0d ticks", p,
                        dist_safe_ticks(p)));
    lh[p]     = a_value;
    hl[p]     = a_value;
    floors[p] = 0;
  end
  if (a_value != BVR_DT_MAX) dist_set_edges(lh, hl, floors, floors);

  apb_read(BVR_REG_PE_CFG, data);
  data[BVR_PE_WIN_LSB+:5]       = 5'(RACE_WIN);
  data[BVR_PE_SETTLE_LSB+:8]    = 8'(RACE_SETTLE);
  data[BVR_PE_VAR_SHIFT_LSB+:4] = 4'(var_shift);
  apb_write(BVR_REG_PE_CFG, data);
  race_w = 32 * (RACE_WIN + 1);
  race_g = RACE_SETTLE;
  wait_periods(2);
endtask

task automatic race_opt_enable();
  apb_write(BVR_REG_OPT_CTRL, {8'd64, 8'(RACE_STEP), 8'd4, 8'h01});
endtask

// Group begin, the start of W1's settle after the lead-in
task automatic race_wait_begin(int max_periods, output int period);
  int limit;
  limit = race_period + max_periods;
  forever begin
    @(negedge clk);
    if (u_dut.bvr_pe_group_begin === 1'b1) begin
      period = race_period;
      return;
    end
    if (race_period > limit) tb_fail($sformatf("no group began within %0d periods", max_periods));
  end
endtask

// No group result up to a period
task automatic race_expect_no_result(int count, int until_period, string what);
  while (race_period <= until_period) @(posedge clk);
  tb_check(race_verdicts == count,
           $sformatf("%s: %0d group results after the decision was dropped", what,
                     race_verdicts - count));
endtask

// B setting of the first group
task automatic race_wait_b(int max_periods, output int period);
  int limit;
  limit = race_period + max_periods;
  forever begin
    @(posedge clk);
    if (race_move_period >= race_period - 1 && race_move_cnt == 1 &&
        race_move_lh == {6{8'(race_a)}} && race_move_hl == {6{8'(race_a - RACE_STEP)}}) begin
      period = race_move_period;
      return;
    end
    if (race_period > limit) tb_fail($sformatf("no B setting within %0d periods", max_periods));
  end
endtask

// Next verdict and PE_STATUS
task automatic race_wait_verdict(int count, int max_periods, output int period, output int cnt,
                                 output logic [31:0] status);
  int limit;
  limit = race_period + max_periods;
  while (race_verdicts <= count) begin
    @(posedge clk);
    if (race_period > limit) tb_fail($sformatf("no verdict within %0d periods", max_periods));
  end
  period = race_verdict_period;
  cnt    = race_verdict_cnt;
  wait_cycles(2);
  apb_read(BVR_REG_PE_STATUS, status);
endtask

// -----------------------------------------------------------------------------
// Store writes meeting an optimizer move
// -----------------------------------------------------------------------------
// Writes completing at counts 316 and 319
localparam int RACE_CMD_LH   = 90;
localparam int RACE_CMD_HL   = 100;
localparam int RACE_FLOOR_HL = 95;

task automatic race_store_writes(int boundary_period);
  race_wait_at(boundary_period - 1, race_issue_cnt(BVR_PERIOD_CYCLES - 4), "store writes");
  apb_write(BVR_REG_DT_CMD + 12'd4, {16'd0, 8'(RACE_CMD_HL), 8'(RACE_CMD_LH)});
  apb_write(BVR_REG_FLOOR + 12'd12, {16'd0, 8'(RACE_FLOOR_HL), 8'd0});
endtask

// Store after the move and the writes
task automatic race_expect_store(int hl_group, string what);
  for (int p = 0; p < 6; p++) begin
    if (p == 1) race_expect_phase(p, RACE_CMD_LH, RACE_CMD_HL, 0, 0, what);
    else if (p == 3)
      race_expect_phase(p, RACE_A, race_clamp(hl_group, RACE_FLOOR_HL), 0, RACE_FLOOR_HL, what);
    else race_expect_phase(p, RACE_A, hl_group, 0, 0, what);
  end
endtask

// The next decision runs the same HL group from the written values, so
// phase 1's HL edge is at its A or its B
task automatic race_expect_after_drop();
  tb_check(race_byte(u_dut.bvr_opt_dt_lh, 1) == RACE_CMD_LH &&
           (race_byte(u_dut.bvr_opt_dt_hl, 1) == RACE_CMD_HL ||
            race_byte(u_dut.bvr_opt_dt_hl, 1) == RACE_CMD_HL - RACE_STEP),
           $sformatf("after the drop: phase 1 live %0d/%0d, written %0d/%0d",
                     race_byte(u_dut.bvr_opt_dt_lh, 1), race_byte(u_dut.bvr_opt_dt_hl, 1),
                     RACE_CMD_LH, RACE_CMD_HL));
endtask

// The writes reach phases of the running group at the boundary where B is
// due, so the decision is dropped there. A is kept, the writes win, and the
// aborted group gives no result.
task automatic test_race_store_b();
  int          start;
  int          b_period;
  int          count;
  logic [31:0] decisions0;
  logic [31:0] decisions1;

  race_opt_setup(4, RACE_A);
  apb_read(BVR_REG_OPT_DECISIONS, decisions0);
  count = race_verdicts;
  race_opt_enable();
  race_wait_begin(400, start);
  b_period = start + race_g + race_w;
  $display("[%0d] race_store_b: group begins in period %0d, B due at %0d", cycle_count, start,
           b_period);

  // Writes meeting B
  race_store_writes(b_period);
  race_wait_at(b_period, 1, "B boundary");
  @(negedge clk);
  race_expect_store(RACE_A, "boundary of W2's settle");

  // No result and no decision
  race_expect_no_result(count, start + 4 * (race_g + race_w) + 1, "race_store_b");
  apb_read(BVR_REG_OPT_DECISIONS, decisions1);
  tb_check(decisions1[15:0] == decisions0[15:0],
           $sformatf("OPT_DECISIONS moves from %0d to %0d", decisions0[15:0], decisions1[15:0]));

  race_expect_after_drop();
  check_no_fault(0, "store writes at B");
endtask

// Writes in the last period of W3, meeting the restore of A. They drop the
// decision at that boundary, and the aborted group gives no result.
task automatic test_race_store_a();
  int          b_period;
  int          a_period;
  int          count;
  logic [31:0] decisions0;
  logic [31:0] decisions1;

  race_opt_setup(4, RACE_A);
  apb_read(BVR_REG_OPT_DECISIONS, decisions0);
  count = race_verdicts;
  race_opt_enable();
  race_wait_b(400, b_period);
  a_period = b_period + 2 * (race_g + race_w);
  $display("[%0d] race_store_a: B applied in period %0d, A due at %0d", cycle_count, b_period,
           a_period);
  for (int p = 0; p < 6; p++) race_expect_phase(p, RACE_A, RACE_A - RACE_STEP, 0, 0, "B setting");

  // Writes meeting the restore
  race_store_writes(a_period);
  race_wait_at(a_period, 1, "A boundary");
  @(negedge clk);
  race_expect_store(RACE_A, "boundary of A2's settle");

  // No result and no decision
  race_expect_no_result(count, a_period + race_g + race_w + 1, "race_store_a");
  apb_read(BVR_REG_OPT_DECISIONS, decisions1);
  tb_check(decisions1[15:0] == decisions0[15:0],
           $sformatf("OPT_DECISIONS moves from %0d to %0d", decisions0[15:0], decisions1[15:0]));
  race_expect_after_drop();
  check_no_fault(0, "store writes at A");
endtask

// -----------------------------------------------------------------------------
// Floor write meeting a raise from a B cycle
// -----------------------------------------------------------------------------
// A discarded group's edge may back off from its B setting or from A, so
// both live HL values are accepted, as in the disturbance tests.
localparam int RACE_RAISE_PHASE = 2;
localparam int RACE_RAISE_LH    = 90;
localparam int RACE_RAISE_HL    = 70;

task automatic test_race_floor_raise_b();
  int          b_period;
  int          flag_period;
  int          backoff;
  int          b_value;
  int          floor_hl;
  int          from_b;
  int          from_a;
  int          live_hl;
  logic [31:0] count0;
  logic [31:0] count1;
  logic [31:0] data;

  race_opt_setup(4, RACE_A);
  apb_read(BVR_REG_DT_CFG, data);
  backoff = int'(data[7:0]);
  apb_read(BVR_REG_SHOOT_CNT + 12'(4 * RACE_RAISE_PHASE), count0);
  race_opt_enable();
  race_wait_b(400, b_period);

  // Expected floor and live values
  flag_period = b_period + race_g + 3;
  b_value     = RACE_A - RACE_STEP;
  floor_hl    = race_sat205(b_value + backoff);
  if (RACE_RAISE_HL > floor_hl) floor_hl = RACE_RAISE_HL;
  from_b      = race_clamp(race_sat205(race_clamp(b_value, RACE_RAISE_HL) + backoff), floor_hl);
  from_a      = race_clamp(race_sat205(race_clamp(RACE_A, RACE_RAISE_HL) + backoff), floor_hl);

  // Flag and floor write in one period
  race_wait_at(flag_period, 150, "flag");
  fork
    dist_inject_shoot(RACE_RAISE_PHASE);
    begin
      race_wait_cnt(198);
      apb_write(BVR_REG_FLOOR + 12'(4 * RACE_RAISE_PHASE),
                {16'd0, 8'(RACE_RAISE_HL), 8'(RACE_RAISE_LH)});
    end
  join

  // Boundary of the raise
  race_wait_at(flag_period + 1, 1, "raise boundary");
  @(negedge clk);
  live_hl = race_byte(u_dut.bvr_opt_dt_hl, RACE_RAISE_PHASE);
  $display("[%0d] race_floor_raise_b: HL live %0d floor %0d, LH live %0d floor %0d, from B %0d, from A %0d",
           cycle_count, live_hl, race_byte(u_dut.bvr_opt_floor_hl, RACE_RAISE_PHASE),
           race_byte(u_dut.bvr_opt_dt_lh, RACE_RAISE_PHASE),
           race_byte(u_dut.bvr_opt_floor_lh, RACE_RAISE_PHASE), from_b, from_a);
  tb_check(race_byte(u_dut.bvr_opt_floor_hl, RACE_RAISE_PHASE) == floor_hl,
           $sformatf("HL floor %0d, expected %0d", race_byte(u_dut.bvr_opt_floor_hl,
                                                            RACE_RAISE_PHASE), floor_hl));
  tb_check(race_byte(u_dut.bvr_opt_floor_lh, RACE_RAISE_PHASE) == RACE_RAISE_LH &&
           race_byte(u_dut.bvr_opt_dt_lh, RACE_RAISE_PHASE) == race_clamp(RACE_A, RACE_RAISE_LH),
           $sformatf("LH live %0d floor %0d, expected %0d and %0d",
                     race_byte(u_dut.bvr_opt_dt_lh, RACE_RAISE_PHASE),
                     race_byte(u_dut.bvr_opt_floor_lh, RACE_RAISE_PHASE),
                     race_clamp(RACE_A, RACE_RAISE_LH), RACE_RAISE_LH));
  tb_check(live_hl == from_b || live_hl == from_a,
           $sformatf("HL live %0d, expected %0d from B or %0d from A", live_hl, from_b, from_a));

  // Group discarded, other phases back at A
  wait_periods(3);
  for (int p = 0; p < 6; p++)
    if (p != RACE_RAISE_PHASE) race_expect_phase(p, RACE_A, RACE_A, 0, 0, "after the discard");
  tb_check(race_byte(u_dut.bvr_opt_floor_hl, RACE_RAISE_PHASE) == floor_hl &&
           race_byte(u_dut.bvr_opt_floor_lh, RACE_RAISE_PHASE) == RACE_RAISE_LH,
           "phase 2 floors moved again after the raise");
  apb_read(BVR_REG_SHOOT_CNT + 12'(4 * RACE_RAISE_PHASE), count1);
  tb_check(count1[15:0] == count0[15:0] + 16'd1,
           $sformatf("SHOOT_CNT %0d moves from %0d to %0d", RACE_RAISE_PHASE, count0[15:0],
                     count1[15:0]));
  prot_expect_reg(BVR_REG_FLOOR + 12'(4 * RACE_RAISE_PHASE),
                  {16'd0, 8'(RACE_RAISE_HL), 8'(RACE_RAISE_LH)}, "FLOOR shadow");
  check_no_fault(0, "floor write and raise from B");
endtask

// -----------------------------------------------------------------------------
// Store writes meeting a band load
// -----------------------------------------------------------------------------
// The first band move measures how many boundaries the load trails THR1
// going live, because the band follows the rail current of a later period.
localparam real RACE_BAND_AMPS = 20.0;
localparam int  RACE_TAB0_LH   = 110;
localparam int  RACE_TAB0_HL   = 120;
localparam int  RACE_TAB1_LH   = 90;
localparam int  RACE_TAB1_HL   = 100;
localparam int  RACE_THR_LOW   = 150;
localparam int  RACE_THR_HIGH  = 300;
localparam int  RACE_THR_ABORT = 400;


localparam int RACE_P1_LH     = 60;
localparam int RACE_P1_HL     = 70;
localparam int RACE_P3_FLOOR  = 130;
localparam int RACE_P4_FLOOR  = 150;
localparam int RACE_P4_LOWER  = 50;
localparam int RACE_P5_FLOOR  = 100;
localparam int RACE_P5_LOWER  = 30;
localparam int RACE_P5_CMD    = 40;

function automatic logic [31:0] race_thr(int thr1);
  return {3'd0, 13'd450, 3'd0, 13'(thr1)};
endfunction

task automatic race_read_band(output int band);
  logic [31:0] data;
  apb_read(rail_reg(0, BVR_RREG_DUTY), data);
  band = int'(data[17:16]);
endtask

// THR1 write and the band load it causes
task automatic race_band_move(int thr1, int max_periods, output int live_period,
                              output int load_period);
  int limit;
  race_wait_cnt(100);
  apb_write(rail_reg(0, BVR_RREG_BAND_THR01), race_thr(thr1));
  live_period = race_period + 1;
  limit       = race_period + max_periods;
  while (!(race_move_period >= live_period && race_move_cnt == 1)) begin
    @(posedge clk);
    if (race_period > limit) tb_fail($sformatf("no band load within %0d periods", max_periods));
  end
  load_period = race_move_period;
endtask

task automatic race_expect_band(int lh, int hl, string what);
  int floors[6];
  floors = '{0, 0, 0, 0, RACE_P4_FLOOR, RACE_P5_FLOOR};
  for (int p = 0; p < 6; p++)
    race_expect_phase(p, race_clamp(lh, floors[p]), race_clamp(hl, floors[p]), floors[p],
                      floors[p], what);
endtask

task automatic test_race_store_band();
  int band;
  int live_period;
  int load_period;
  int delay;

  // Rail in band 1
  reset_dut(8);
  wait_cycles(8);
  set_load(0, RACE_BAND_AMPS);
  start_rail(0, DIST_MV);
  wait_periods(20);
  apb_write(BVR_REG_DT_TABLE, {16'd0, 8'(RACE_TAB0_HL), 8'(RACE_TAB0_LH)});
  apb_write(BVR_REG_DT_TABLE + 12'd4, {16'd0, 8'(RACE_TAB1_HL), 8'(RACE_TAB1_LH)});
  apb_write(BVR_REG_FLOOR + 12'd16, {16'd0, 8'(RACE_P4_FLOOR), 8'(RACE_P4_FLOOR)});
  apb_write(BVR_REG_FLOOR + 12'd20, {16'd0, 8'(RACE_P5_FLOOR), 8'(RACE_P5_FLOOR)});
  wait_periods(3);
  race_read_band(band);
  tb_check(band == 1, $sformatf("band %0d at %.0f A, expected 1", band, RACE_BAND_AMPS));

  // Delay from the threshold going live to the load
  race_band_move(RACE_THR_HIGH, 16, live_period, load_period);
  delay = load_period - live_period;
  @(negedge clk);
  $display("[%0d] race_store_band: band 0 loaded %0d boundaries after THR1 went live",
           cycle_count, delay);
  race_expect_band(RACE_TAB0_LH, RACE_TAB0_HL, "band 0 alone");
  race_read_band(band);
  tb_check(band == 0, $sformatf("band %0d after THR1 rose, expected 0", band));

  // Back to band 1
  race_band_move(RACE_THR_LOW, 16, live_period, load_period);
  @(negedge clk);
  tb_check(load_period - live_period == delay,
           $sformatf("band 1 loaded %0d boundaries after THR1 went live, band 0 took %0d",
                     load_period - live_period, delay));
  race_expect_band(RACE_TAB1_LH, RACE_TAB1_HL, "band 1 alone");
  wait_periods(2);

  // Band 0 again, with five writes in the last cycles before its load
  race_wait_cnt(100);
  apb_write(rail_reg(0, BVR_RREG_BAND_THR01), race_thr(RACE_THR_HIGH));
  live_period = race_period + 1;
  load_period = live_period + delay;
  race_wait_at(load_period - 1, race_issue_cnt(BVR_PERIOD_CYCLES - 13), "band writes");
  apb_write(BVR_REG_DT_CMD + 12'd4, {16'd0, 8'(RACE_P1_HL), 8'(RACE_P1_LH)});
  apb_write(BVR_REG_FLOOR + 12'd12, {16'd0, 8'(RACE_P3_FLOOR), 8'(RACE_P3_FLOOR)});
  apb_write(BVR_REG_FLOOR + 12'd16, {16'd0, 8'(RACE_P4_LOWER), 8'(RACE_P4_LOWER)});
  apb_write(BVR_REG_FLOOR + 12'd20, {16'd0, 8'(RACE_P5_LOWER), 8'(RACE_P5_LOWER)});
  apb_write(BVR_REG_DT_CMD + 12'd20, {16'd0, 8'(RACE_P5_CMD), 8'(RACE_P5_CMD)});

  // Store after the load and the writes
  race_wait_at(load_period, 1, "band boundary");
  @(negedge clk);
  race_expect_phase(0, RACE_TAB0_LH, RACE_TAB0_HL, 0, 0, "band load with writes");
  race_expect_phase(1, RACE_P1_LH, RACE_P1_HL, 0, 0, "band load with writes");
  race_expect_phase(2, RACE_TAB0_LH, RACE_TAB0_HL, 0, 0, "band load with writes");
  race_expect_phase(3, race_clamp(RACE_TAB0_LH, RACE_P3_FLOOR),
                    race_clamp(RACE_TAB0_HL, RACE_P3_FLOOR), RACE_P3_FLOOR, RACE_P3_FLOOR,
                    "band load with writes");
  race_expect_phase(4, RACE_TAB0_LH, RACE_TAB0_HL, RACE_P4_LOWER, RACE_P4_LOWER,
                    "band load with writes");
  race_expect_phase(5, RACE_P5_CMD, RACE_P5_CMD, RACE_P5_LOWER, RACE_P5_LOWER,
                    "band load with writes");
  race_read_band(band);
  tb_check(band == 0, $sformatf("band %0d after the race, expected 0", band));
  check_no_fault(0, "band load with writes");
endtask

// A band change in B1 aborts the group. At its boundary A is restored, the
// band-0 entries are loaded over it, and the writes are loaded last.
localparam int RACE_ABORT_FLOOR = 130;

task automatic test_race_store_abort();
  int          b_period;
  int          live_period;
  int          load_period;
  int          delay;
  int          count;
  logic [31:0] decisions0;
  logic [31:0] decisions1;

  race_opt_setup(4, RACE_A);
  apb_write(BVR_REG_DT_TABLE, {16'd0, 8'(RACE_TAB0_HL), 8'(RACE_TAB0_LH)});
  apb_write(BVR_REG_DT_TABLE + 12'd4, {16'd0, 8'(RACE_A), 8'(RACE_A)});

  // Delay from the threshold going live to the load
  race_band_move(RACE_THR_ABORT, 16, live_period, load_period);
  delay = load_period - live_period;
  race_band_move(RACE_THR_LOW, 16, live_period, load_period);
  tb_check(load_period - live_period == delay,
           $sformatf("band loads %0d and %0d boundaries after THR1 went live", delay,
                     load_period - live_period));
  wait_periods(2);
  for (int p = 0; p < 6; p++) race_expect_phase(p, RACE_A, RACE_A, 0, 0, "band 1 before the group");

  // Group with B applied
  apb_read(BVR_REG_OPT_DECISIONS, decisions0);
  count = race_verdicts;
  race_opt_enable();
  race_wait_b(400, b_period);

  // Band change and writes at one boundary in B1
  load_period = b_period + race_g + 4;
  race_wait_at(load_period - delay - 1, 100, "threshold write");
  apb_write(rail_reg(0, BVR_RREG_BAND_THR01), race_thr(RACE_THR_ABORT));
  race_wait_at(load_period - 1, race_issue_cnt(BVR_PERIOD_CYCLES - 4), "abort writes");
  apb_write(BVR_REG_DT_CMD + 12'd4, {16'd0, 8'(RACE_CMD_HL), 8'(RACE_CMD_LH)});
  apb_write(BVR_REG_FLOOR + 12'd12, {16'd0, 8'(RACE_ABORT_FLOOR), 8'd0});
  race_wait_at(load_period, 1, "abort boundary");
  @(negedge clk);
  for (int p = 0; p < 6; p++) begin
    if (p == 1) race_expect_phase(p, RACE_CMD_LH, RACE_CMD_HL, 0, 0, "abort with writes");
    else if (p == 3)
      race_expect_phase(p, RACE_TAB0_LH, race_clamp(RACE_TAB0_HL, RACE_ABORT_FLOOR), 0,
                        RACE_ABORT_FLOOR, "abort with writes");
    else race_expect_phase(p, RACE_TAB0_LH, RACE_TAB0_HL, 0, 0, "abort with writes");
  end

  // No verdict where the aborted group would end
  race_wait_at(b_period + 3 * (race_g + race_w), 100, "end of the aborted group");
  apb_read(BVR_REG_OPT_DECISIONS, decisions1);
  tb_check(decisions1[15:0] == decisions0[15:0],
           $sformatf("OPT_DECISIONS moves from %0d to %0d", decisions0[15:0], decisions1[15:0]));
  tb_check(race_verdicts == count || race_verdict_code == 2'd0,
           $sformatf("verdict %0d after an abort", race_verdict_code));
  check_no_fault(0, "abort with writes");
endtask

// -----------------------------------------------------------------------------
// PE_VAR_INIT reload and the update of V
// -----------------------------------------------------------------------------
localparam logic [31:0] RACE_VAR_RELOAD = 32'h0000_1234;

task automatic race_read_var(output longint value);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] again;
  do begin
    apb_read(BVR_REG_PE_VAR_HI, high);
    apb_read(BVR_REG_PE_VAR_LO, low);
    apb_read(BVR_REG_PE_VAR_HI, again);
  end while (high != again);
  value = {18'd0, high[13:0], low};
endtask

// First B setting of the next group, from the estimator's apply strobe
task automatic race_wait_next_b(int after_period, int max_periods, output int period);
  int limit;
  limit = race_period + max_periods;
  forever begin
    @(negedge clk);
    if (race_period > after_period && u_dut.bvr_pe_apply_b === 1'b1) begin
      period = race_period;
      return;
    end
    if (race_period > limit) tb_fail($sformatf("no B setting within %0d periods", max_periods));
  end
endtask

// First change of V around a boundary
task automatic race_find_var_update(int from_period, int periods, longint prior,
                                    output int period, output int cnt);
  logic [31:0] low;
  int          setup_period;
  int          setup_cnt;
  period = -1;
  cnt    = -1;
  race_wait_at(from_period - 1, BVR_PERIOD_CYCLES - 24, "variance poll");
  while (race_period < from_period + periods) begin
    // The read's setup cycle follows the one sampled here
    @(negedge clk);
    setup_period = race_period;
    setup_cnt    = int'(u_dut.bvr_dpwm_cnt) + 1;
    if (setup_cnt == BVR_PERIOD_CYCLES) begin
      setup_period++;
      setup_cnt = 0;
    end
    apb_read(BVR_REG_PE_VAR_LO, low);
    if (low != prior[31:0]) begin
      period = setup_period;
      cnt    = setup_cnt;
      return;
    end
  end
endtask

// With VAR_SHIFT at 0 a clean group sets V to Z^2, so V reading the reload
// value after the group shows that the reload won.
task automatic test_race_var_init();
  int          b_period;
  int          end_period;
  int          verdict_period;
  int          verdict_cnt;
  int          update_period;
  int          update_cnt;
  int          offset;
  int          met;
  int          count;
  longint      value;
  logic [31:0] status;

  race_opt_setup(0, BVR_DT_MAX);
  race_read_var(value);
  tb_check(value == longint'(BVR_RESET_PE_VAR_INIT),
           $sformatf("V reads 0x%0h after reset", value));
  race_opt_enable();

  // Update cycle, from the first clean group
  offset = -1;
  race_wait_b(400, b_period);
  for (int group = 0; group < RACE_GROUPS && offset < 0; group++) begin
    if (group > 0) race_wait_next_b(verdict_period, 400, b_period);
    end_period = b_period + 3 * (race_g + race_w);
    count      = race_verdicts;
    race_read_var(value);
    race_find_var_update(end_period, 3, value, update_period, update_cnt);
    race_wait_verdict(count, 4, verdict_period, verdict_cnt, status);
    $display("[%0d] race_var_init: group ends at %0d, verdict %0d at %0d/%0d flag %0d, V read changed at %0d/%0d",
             cycle_count, end_period, race_verdict_code, verdict_period, verdict_cnt,
             status[BVR_PE_GROUP_FLAG], update_period, update_cnt);
    if (status[BVR_PE_GROUP_FLAG]) begin
      tb_check(update_period < 0, "V moved after a flagged group");
      continue;
    end
    if (update_period < 0) tb_fail("V did not move after a clean group");
    offset = update_period - end_period;
    if (update_cnt > 3)
      tb_fail($sformatf("V is updated between counts %0d and %0d of period %0d after the group ends and a reload lands in the first cycle after a boundary, so the two cannot fall in one cycle",
                        update_cnt - 3, update_cnt, offset));
  end
  if (offset < 0) tb_fail($sformatf("no clean group in %0d", RACE_GROUPS));

  // Reload live at the boundary where the update falls
  met = 0;
  for (int group = 0; group < RACE_GROUPS && met == 0; group++) begin
    race_wait_next_b(verdict_period, 400, b_period);
    end_period = b_period + 3 * (race_g + race_w);
    count      = race_verdicts;
    race_wait_at(end_period + offset - 1, 200, "reload write");
    apb_write(BVR_REG_PE_VAR_INIT, RACE_VAR_RELOAD);
    race_wait_at(end_period + offset, 200, "reload check");
    race_read_var(value);
    race_wait_verdict(count, 4, verdict_period, verdict_cnt, status);
    $display("[%0d] race_var_init: reload at boundary %0d, verdict %0d flag %0d, V 0x%0h",
             cycle_count, end_period + offset, race_verdict_code, status[BVR_PE_GROUP_FLAG],
             value);
    tb_check(value == longint'(RACE_VAR_RELOAD),
             $sformatf("V reads 0x%0h after the reload met the update, expected 0x%0h", value,
                       RACE_VAR_RELOAD));
    if (!status[BVR_PE_GROUP_FLAG]) met++;
  end
  tb_check(met > 0, "no clean group met the reload");

  // The next clean group updates V again
  for (int group = 0; group < RACE_GROUPS; group++) begin
    race_wait_verdict(race_verdicts, 8 * (race_g + race_w), verdict_period, verdict_cnt, status);
    if (status[BVR_PE_GROUP_FLAG]) continue;
    wait_periods(2);
    race_read_var(value);
    tb_check(value != longint'(RACE_VAR_RELOAD), "V still reads the reload after a later clean group");
    break;
  end
  check_no_fault(0, "variance reload");
endtask

// Reference model state, absent without the bound checkers
function automatic longint race_model_variance();
`ifndef BVR_NO_CHECKERS
  return u_dut.u_opt_ref.variance;
`else
  return -1;
`endif
endfunction

function automatic int race_model_mismatches();
`ifndef BVR_NO_CHECKERS
  return u_dut.u_opt_ref.mismatch_cnt;
`else
  return -1;
`endif
endfunction

// Reload of 0 during a group
task automatic race_var_reload(string name, int offset);
  int          b_period;
  int          reload_period;
  int          verdict_period;
  int          verdict_cnt;
  int          done;
  int          count;
  longint      value;
  longint      prior;
  logic [31:0] status;
  logic [31:0] dp;

  race_opt_setup(4, BVR_DT_MAX);
  opt_readback();
  race_opt_enable();
  race_wait_b(400, b_period);
  done = 0;
  for (int group = 0; group < RACE_GROUPS && done == 0; group++) begin
    if (group > 0) race_wait_next_b(verdict_period, 400, b_period);
    reload_period = (u_dut.bvr_pe_order ? b_period : b_period - (race_g + race_w)) + offset;
    count         = race_verdicts;
    race_wait_at(reload_period - 1, 100, "reload write");
    apb_write(BVR_REG_PE_VAR_INIT, 32'd0);
    race_wait_at(reload_period - 1, 280, "V before the reload");
    race_read_var(prior);
    race_wait_at(reload_period, 4, "V after the reload");
    race_read_var(value);
    tb_check(value == 0, $sformatf("V reads 0x%0h after the reload of 0 went live", value));
    if (group == 0)
      tb_check(prior == longint'(BVR_RESET_PE_VAR_INIT),
               $sformatf("V reads 0x%0h before the reload went live", prior));

    race_wait_verdict(count, 4 * (race_g + race_w) + 8, verdict_period, verdict_cnt, status);
    apb_read(BVR_REG_PE_DP, dp);
    wait_periods(1);
    race_read_var(value);
    $display("[%0d] %s: reload live in period %0d, verdict %0d in period %0d flag %0d, dP %0d, V 0x%0h, model V 0x%0h",
             cycle_count, name, reload_period, race_verdict_code, verdict_period,
             status[BVR_PE_GROUP_FLAG], $signed(dp), value, race_model_variance());
    if (status[BVR_PE_GROUP_FLAG]) begin
      tb_check(value == 0, $sformatf("V reads 0x%0h after a flagged group", value));
      continue;
    end
    // A group that completes no pair runs no test, and the model checks the
    // verdict of one that does
    if (!status[BVR_PE_PAIR])
      tb_check(race_verdict_code == 2'd0,
               $sformatf("verdict %0d from a group that completed no pair", race_verdict_code));
    tb_check(value == race_model_variance(),
             $sformatf("V reads 0x%0h, model 0x%0h", value, race_model_variance()));
    done++;
  end
  tb_check(done > 0, "no clean group after a reload");
  tb_check(opt_ref_on(), "the reference model is off");
  tb_check(race_model_mismatches() == 0,
           $sformatf("%0d optimizer model mismatches", race_model_mismatches()));
  opt_readback_on = 1'b0;
  check_no_fault(0, name);
endtask

// Reload live in W2's accumulation
task automatic test_race_var_group();
  race_var_reload("race_var_group", 2 * RACE_SETTLE + 32 * (RACE_WIN + 1) + 4);
endtask

// Reload live at the boundary that ends W4
task automatic test_race_var_end();
  race_var_reload("race_var_end", 4 * (RACE_SETTLE + 32 * (RACE_WIN + 1)));
endtask

// -----------------------------------------------------------------------------
// Front-end reject model
// -----------------------------------------------------------------------------
// Settings follow the writes at the next boundary, so writes must complete
// away from the boundary cycle.
int  race_fe_min      [RACE_CHANNELS];
int  race_fe_max      [RACE_CHANNELS];
int  race_fe_stuck    [RACE_CHANNELS];
int  race_fe_stale    [RACE_CHANNELS];
int  race_fe_min_next [RACE_CHANNELS];
int  race_fe_max_next [RACE_CHANNELS];
int  race_fe_stuck_next[RACE_CHANNELS];
int  race_fe_stale_next[RACE_CHANNELS];
bit  race_fe_open     [RACE_CHANNELS];
longint race_fe_req_at[RACE_CHANNELS];
int  race_fe_last     [RACE_CHANNELS];
int  race_fe_run      [RACE_CHANNELS];
longint race_fe_rejects[RACE_CHANNELS];
longint race_fe_samples[RACE_CHANNELS];
longint race_fe_requests[RACE_CHANNELS];

function automatic logic [31:0] race_fe_range_reset(int c);
  if (c < RACE_CH_IPH0) return 32'h007F_0080;
  if (c < RACE_CH_VIN) return 32'h01FF_0200;
  return 32'h0FFF_0000;
endfunction

function automatic logic [31:0] race_fe_chan_reset(int c);
  if (c < RACE_CH_IPH0) return 32'h0040_0000;
  if (c == RACE_CH_VIN) return 32'h0040_0001;
  return 32'h0040_4001;
endfunction

function automatic int race_fe_width(int c);
  if (c < RACE_CH_IPH0) return 8;
  if (c < RACE_CH_VIN) return 10;
  return 12;
endfunction

function automatic int race_fe_code(int c, logic [31:0] raw);
  int width;
  width = race_fe_width(c);
  if (c >= RACE_CH_VIN) return int'(raw & ((32'd1 << width) - 1));
  return int'($signed(raw << (32 - width))) >>> (32 - width);
endfunction

function automatic void race_fe_decode(int c, logic [31:0] range, logic [31:0] chan,
                                       output int min, output int max, output int stuck,
                                       output int stale);
  min   = race_fe_code(c, range);
  max   = race_fe_code(c, range >> 16);
  stuck = int'(chan[15:8]);
  stale = (chan[23:16] == 8'd0) ? 1 : int'(chan[23:16]);
endfunction

function automatic void race_fe_reset_model();
  for (int c = 0; c < RACE_CHANNELS; c++) begin
    race_fe_decode(c, race_fe_range_reset(c), race_fe_chan_reset(c), race_fe_min[c],
                   race_fe_max[c], race_fe_stuck[c], race_fe_stale[c]);
    race_fe_min_next[c]   = race_fe_min[c];
    race_fe_max_next[c]   = race_fe_max[c];
    race_fe_stuck_next[c] = race_fe_stuck[c];
    race_fe_stale_next[c] = race_fe_stale[c];
    race_fe_open[c]       = 1'b0;
    race_fe_last[c]       = 1 << 20;
    race_fe_run[c]        = 0;
    race_fe_rejects[c]    = 0;
    race_fe_samples[c]    = 0;
    race_fe_requests[c]   = 0;
  end
endfunction

function automatic void race_fe_answer(int c, int code);
  bit stuck;
  race_fe_samples[c]++;
  if (code == race_fe_last[c]) race_fe_run[c] = (race_fe_run[c] < 255) ? race_fe_run[c] + 1 : 255;
  else race_fe_run[c] = 1;
  race_fe_last[c] = code;
  stuck = race_fe_stuck[c] != 0 && race_fe_run[c] >= race_fe_stuck[c];
  if (stuck || code < race_fe_min[c] || code > race_fe_max[c]) race_fe_rejects[c]++;
endfunction

// One channel, one cycle
function automatic void race_fe_cycle(int c, bit req, bit vld, int code, longint cycle);
  if (vld && race_fe_open[c]) begin
    race_fe_open[c] = 1'b0;
    race_fe_answer(c, code);
  end
  if (race_fe_open[c] && (req || cycle == race_fe_req_at[c] + longint'(race_fe_stale[c]))) begin
    race_fe_open[c] = 1'b0;
    race_fe_rejects[c]++;
  end
  if (req) begin
    race_fe_requests[c]++;
    race_fe_open[c]   = 1'b1;
    race_fe_req_at[c] = cycle;
  end
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    race_fe_reset_model();
  end else begin
    if (u_dut.bvr_dpwm_period === 1'b1) begin
      race_fe_min   = race_fe_min_next;
      race_fe_max   = race_fe_max_next;
      race_fe_stuck = race_fe_stuck_next;
      race_fe_stale = race_fe_stale_next;
    end
    for (int r = 0; r < RAILS; r++)
      race_fe_cycle(RACE_CH_ERR0 + r, bvr_err_req_o[r], bvr_err_vld_i[r],
                    race_fe_code(RACE_CH_ERR0, 32'(bvr_err_data_i[r*8+:8])), cycle_count);
    for (int p = 0; p < 6; p++)
      race_fe_cycle(RACE_CH_IPH0 + p, bvr_iph_req_o[p], bvr_iph_vld_i[p],
                    race_fe_code(RACE_CH_IPH0, 32'(bvr_iph_data_i[p*10+:10])), cycle_count);
    race_fe_cycle(RACE_CH_VIN, bvr_vin_req_o, bvr_vin_vld_i, int'(bvr_vin_data_i), cycle_count);
    race_fe_cycle(RACE_CH_IIN, bvr_iin_req_o, bvr_iin_vld_i, int'(bvr_iin_data_i), cycle_count);
  end
end

// Register writes
task automatic race_fe_write_range(int c, logic [31:0] value);
  race_wait_cnt(100);
  apb_write(BVR_REG_FE_RANGE + 12'(4 * c), value);
  race_fe_min_next[c] = race_fe_code(c, value);
  race_fe_max_next[c] = race_fe_code(c, value >> 16);
endtask

task automatic race_fe_write_chan(int c, logic [31:0] value);
  int min;
  int max;
  race_wait_cnt(100);
  apb_write(BVR_REG_FE_CHAN + 12'(4 * c), value);
  race_fe_decode(c, 32'd0, value, min, max, race_fe_stuck_next[c], race_fe_stale_next[c]);
endtask

function automatic bit race_fe_mapped(int c);
  return !(RAILS == 1 && c == RACE_CH_ERR1);
endfunction

// Counters and model counts
task automatic race_fe_snapshot(output longint counts[RACE_CHANNELS],
                                output longint model[RACE_CHANNELS]);
  logic [31:0] data;
  race_wait_cnt(BVR_PERIOD_CYCLES - 60);
  model = race_fe_rejects;
  for (int c = 0; c < RACE_CHANNELS; c++) begin
    counts[c] = 0;
    if (!race_fe_mapped(c)) continue;
    apb_read(BVR_REG_REJ_CNT + 12'(4 * c), data);
    counts[c] = longint'(data[15:0]);
  end
endtask

task automatic race_fe_compare(longint counts0[RACE_CHANNELS], longint model0[RACE_CHANNELS],
                               longint counts1[RACE_CHANNELS], longint model1[RACE_CHANNELS],
                               string what);
  for (int c = 0; c < RACE_CHANNELS; c++) begin
    if (!race_fe_mapped(c)) continue;
    $display("%s: channel %0d REJ_CNT +%0d, model +%0d, %0d samples, %0d requests", what, c,
             counts1[c] - counts0[c], model1[c] - model0[c], race_fe_samples[c],
             race_fe_requests[c]);
    tb_check(counts1[c] - counts0[c] == model1[c] - model0[c],
             $sformatf("%s: channel %0d REJ_CNT moves by %0d, expected %0d", what, c,
                       counts1[c] - counts0[c], model1[c] - model0[c]));
  end
endtask

// -----------------------------------------------------------------------------
// Front-end register tests
// -----------------------------------------------------------------------------
// Reset values of every channel
task automatic test_fe_reset();
  logic [31:0] data;
  logic        slverr;

  reset_dut(8);
  wait_cycles(8);
  for (int c = 0; c < RACE_CHANNELS; c++) begin
    if (!race_fe_mapped(c)) continue;
    apb_write(BVR_REG_FE_RANGE + 12'(4 * c), 32'h0005_0003);
    apb_write(BVR_REG_FE_CHAN + 12'(4 * c), 32'h0007_0601);
  end
  wait_periods(2);
  reset_dut(8);
  wait_cycles(8);

  for (int c = 0; c < RACE_CHANNELS; c++) begin
    apb_xfer(1'b0, BVR_REG_FE_RANGE + 12'(4 * c), 32'd0, 4'h0, data, slverr);
    if (!race_fe_mapped(c)) begin
      tb_check(slverr, $sformatf("FE_RANGE %0d is mapped in the six-phase build", c));
    end else begin
      tb_check(!slverr && data == race_fe_range_reset(c),
               $sformatf("FE_RANGE %0d reads 0x%08h, PSLVERR %0d, expected 0x%08h", c, data,
                         slverr, race_fe_range_reset(c)));
    end
    apb_xfer(1'b0, BVR_REG_FE_CHAN + 12'(4 * c), 32'd0, 4'h0, data, slverr);
    if (!race_fe_mapped(c)) begin
      tb_check(slverr, $sformatf("FE_CHAN %0d is mapped in the six-phase build", c));
    end else begin
      tb_check(!slverr && data == race_fe_chan_reset(c),
               $sformatf("FE_CHAN %0d reads 0x%08h, PSLVERR %0d, expected 0x%08h", c, data,
                         slverr, race_fe_chan_reset(c)));
    end
  end
endtask

// Stuck run length on one phase-current channel
localparam int RACE_STUCK_PHASE  = 2;
localparam int RACE_STUCK_RUN    = 6;
localparam int RACE_FREEZE       = 12;

task automatic test_fe_stuck_one();
  longint counts0[RACE_CHANNELS];
  longint model0 [RACE_CHANNELS];
  longint counts1[RACE_CHANNELS];
  longint model1 [RACE_CHANNELS];
  int     channel;

  dist_start(RACE_BAND_AMPS);
  channel = RACE_CH_IPH0 + RACE_STUCK_PHASE;
  for (int c = RACE_CH_IPH0; c < RACE_CH_VIN; c++)
    race_fe_write_chan(c, (c == channel) ? {16'h0040, 8'(RACE_STUCK_RUN), 8'h01} : 32'h0040_0001);
  wait_periods(2);
  race_fe_snapshot(counts0, model0);

  for (int p = 0; p < 6; p++) u_iph_adc.freeze(p);
  wait_periods(RACE_FREEZE);
  for (int p = 0; p < 6; p++) u_iph_adc.freeze(p, 1'b0);
  wait_periods(4);
  race_fe_snapshot(counts1, model1);

  race_fe_compare(counts0, model0, counts1, model1, "fe_stuck_one");
  tb_check(model1[channel] - model0[channel] >= longint'(RACE_FREEZE),
           $sformatf("only %0d stuck rejects expected on channel %0d, the case did not happen",
                     model1[channel] - model0[channel], channel));
  check_no_fault(0, "stuck threshold on one channel");
endtask

// Range on input V alone
localparam int RACE_VIN_MAX = 2000;

task automatic test_fe_range_vin();
  longint counts0[RACE_CHANNELS];
  longint model0 [RACE_CHANNELS];
  longint counts1[RACE_CHANNELS];
  longint model1 [RACE_CHANNELS];
  longint samples;

  dist_start(RACE_BAND_AMPS);
  race_fe_snapshot(counts0, model0);
  samples = race_fe_samples[RACE_CH_VIN];
  race_fe_write_range(RACE_CH_VIN, {4'd0, 12'(RACE_VIN_MAX), 16'd0});
  wait_periods(16);
  race_fe_write_range(RACE_CH_VIN, race_fe_range_reset(RACE_CH_VIN));
  wait_periods(2);
  race_fe_snapshot(counts1, model1);

  race_fe_compare(counts0, model0, counts1, model1, "fe_range_vin");
  tb_check(model1[RACE_CH_VIN] - model0[RACE_CH_VIN] >= 30,
           $sformatf("%0d input V rejects expected from %0d samples, the case did not happen",
                     model1[RACE_CH_VIN] - model0[RACE_CH_VIN],
                     race_fe_samples[RACE_CH_VIN] - samples));
  check_no_fault(0, "input V range");
endtask

// Stale timeout below the converter latency on one channel
localparam int RACE_STALE_PHASE = 3;
localparam int RACE_STALE_SHORT = 4;

task automatic test_fe_stale_one();
  longint counts0[RACE_CHANNELS];
  longint model0 [RACE_CHANNELS];
  longint counts1[RACE_CHANNELS];
  longint model1 [RACE_CHANNELS];
  longint requests;
  int     channel;

  dist_start(RACE_BAND_AMPS);
  channel = RACE_CH_IPH0 + RACE_STALE_PHASE;
  race_fe_snapshot(counts0, model0);
  requests = race_fe_requests[channel];
  race_fe_write_chan(channel, {8'd0, 8'(RACE_STALE_SHORT), 16'h4001});
  wait_periods(16);
  race_fe_write_chan(channel, race_fe_chan_reset(channel));
  wait_periods(2);
  race_fe_snapshot(counts1, model1);

  race_fe_compare(counts0, model0, counts1, model1, "fe_stale_one");
  tb_check(model1[channel] - model0[channel] >= 16,
           $sformatf("%0d stale rejects expected from %0d requests, the case did not happen",
                     model1[channel] - model0[channel], race_fe_requests[channel] - requests));
  check_no_fault(0, "stale timeout on one channel");
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
`define BVR_RACE_TESTS \
  `BVR_TEST(race_store_b) \
  `BVR_TEST(race_store_a) \
  `BVR_TEST(race_store_band) \
  `BVR_TEST(race_floor_raise_b) \
  `BVR_TEST(race_store_abort) \
  `BVR_TEST(race_var_init) \
  `BVR_TEST(race_var_group) \
  `BVR_TEST(race_var_end) \
  `BVR_TEST(fe_reset) \
  `BVR_TEST(fe_stuck_one) \
  `BVR_TEST(fe_range_vin) \
  `BVR_TEST(fe_stale_one)
