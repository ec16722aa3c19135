// =============================================================================
// tests_regs.svh : register races and boundary timing at the top level
// =============================================================================

// -----------------------------------------------------------------------------
// Event monitors
// -----------------------------------------------------------------------------
// Cycle of the latest STAGE clear and set of rail 0, counter clear, shoot-through
// event per phase, write completing in a boundary cycle, and change of the live
// LH dead time of phase 4. Tests only read these.
longint regs_clear_cycle;
longint regs_set_cycle;
longint regs_cnt_clear_cycle;
longint regs_shoot_cycle[6];
longint regs_boundary_write_cycle;
longint regs_periods;
longint regs_last_period_cycle;
longint regs_live_change_period;
longint regs_live_change_delay;
logic [7:0] regs_live_last;

always @(posedge clk) begin
  if (u_dut.bvr_dpwm_period === 1'b1) begin
    regs_periods           <= regs_periods + 1;
    regs_last_period_cycle <= cycle_count;
  end
  regs_live_last <= u_dut.bvr_opt_dt_lh[4*8+:8];
  if (u_dut.bvr_opt_dt_lh[4*8+:8] !== regs_live_last) begin
    regs_live_change_period <= regs_periods;
    regs_live_change_delay  <= cycle_count - regs_last_period_cycle;
  end
  if (u_dut.bvr_regs_fault_clr[BVR_FLT_STAGE] === 1'b1) regs_clear_cycle <= cycle_count;
  if (u_dut.u_seq.g_rail[0].u_rail.fault_set[BVR_FLT_STAGE] === 1'b1) regs_set_cycle <= cycle_count;
  if (u_dut.bvr_regs_cnt_clr === 1'b1) regs_cnt_clear_cycle <= cycle_count;
  for (int p = 0; p < 6; p++) if (u_dut.bvr_prot_shoot[p] === 1'b1) regs_shoot_cycle[p] <= cycle_count;
  if (u_dut.u_regs.apb_write === 1'b1 && u_dut.bvr_dpwm_period === 1'b1)
    regs_boundary_write_cycle <= cycle_count;
end

// Pulse on a stage-fault or shoot-through input, from a falling edge
task automatic regs_pulse(bit stage, int phase, int cycles);
  @(negedge clk);
  if (stage) inj_stage_fault[phase] = 1'b1;
  else inj_shoot[phase] = 1'b1;
  repeat (cycles) @(negedge clk);
  inj_stage_fault[phase] = 1'b0;
  inj_shoot[phase]       = 1'b0;
endtask

// -----------------------------------------------------------------------------
// Write-one-to-clear meeting a new event
// -----------------------------------------------------------------------------
// FAULT0.STAGE is set by a stage-fault pulse, then cleared by writing one at
// a swept offset from a second pulse. The bit must read 0 only
// when the second event came before the clear, because a set meets a clear
// with the set winning. The sweep must hit the same-cycle case.
task automatic test_reg_race_w1c();
  logic [31:0] data;
  int          distance;
  int          same_cycle = 0;
  int          earlier = 0;
  int          later = 0;

  reset_dut(8);
  wait_cycles(8);

  for (int offset = 0; offset < 14; offset++) begin
    // First event, then wait for it to latch
    regs_pulse(1'b1, 0, 2);
    wait_cycles(12);
    apb_read(BVR_REG_FAULT0, data);
    tb_check(data[BVR_FLT_STAGE] === 1'b1, $sformatf("offset %0d: STAGE not latched", offset));

    // Clear and second event
    fork
      begin
        wait_cycles(offset);
        apb_write(BVR_REG_FAULT0, 32'd1 << BVR_FLT_STAGE);
      end
      regs_pulse(1'b1, 0, 2);
    join
    wait_cycles(12);

    distance = int'(regs_set_cycle - regs_clear_cycle);
    apb_read(BVR_REG_FAULT0, data);
    tb_check(data[BVR_FLT_STAGE] === (distance >= 0),
             $sformatf("offset %0d: set %0d cycles after the clear, STAGE reads %0d", offset,
                       distance, data[BVR_FLT_STAGE]));
    if (distance == 0) same_cycle++;
    else if (distance < 0) earlier++;
    else later++;

    // Leave the bit clear for the next round
    apb_write(BVR_REG_FAULT0, 32'd1 << BVR_FLT_STAGE);
    wait_cycles(4);
    apb_read(BVR_REG_FAULT0, data);
    tb_check(data == 32'd0, $sformatf("offset %0d: FAULT0 reads 0x%02h after the last clear", offset,
                                      data));
  end
  $display("[%0d] W1C race: %0d same-cycle, %0d earlier, %0d later events", cycle_count, same_cycle,
           earlier, later);
  tb_check(same_cycle > 0 && earlier > 0 && later > 0, "the sweep missed a case");
endtask

// -----------------------------------------------------------------------------
// Counter clear meeting a count
// -----------------------------------------------------------------------------
// A CNT_CLEAR write at swept offsets around a shoot-through event on phase 3.
// SHOOT_CNT 3 reads 1 when the event lands in the clear cycle or later and 0
// when it lands before. No rail runs, so no floor reaches 205 and no fault is
// raised.
task automatic test_reg_race_count();
  logic [31:0] data;
  int          distance;
  int          same_cycle = 0;

  reset_dut(8);
  wait_cycles(8);

  for (int offset = 0; offset < 14; offset++) begin
    fork
      begin
        wait_cycles(offset);
        apb_write(BVR_REG_CNT_CLEAR, BVR_MASK_CNT_CLEAR);
      end
      regs_pulse(1'b0, 3, 3);
    join
    wait_cycles(12);

    distance = int'(regs_shoot_cycle[3] - regs_cnt_clear_cycle);
    apb_read(BVR_REG_SHOOT_CNT + 12'd12, data);
    tb_check(data == ((distance >= 0) ? 32'd1 : 32'd0),
             $sformatf("offset %0d: event %0d cycles after the clear, SHOOT_CNT 3 reads %0d", offset,
                       distance, data));
    if (distance == 0) same_cycle++;
  end
  tb_check(same_cycle > 0, "no event met the clear in its cycle");
endtask

// -----------------------------------------------------------------------------
// Software floor write meeting a shoot-through raise
// -----------------------------------------------------------------------------
function automatic int regs_sat205(int value);
  return (value > BVR_DT_MAX) ? BVR_DT_MAX : value;
endfunction

function automatic int regs_clamp(int value, int floor);
  int low;
  low = (floor > BVR_DT_HARD_FLOOR) ? floor : BVR_DT_HARD_FLOOR;
  value = regs_sat205(value);
  return (value < low) ? low : value;
endfunction

// One boundary applies the software floor, then the back-off and raise
// (section 9 order). No optimizer group runs, so both edges back off.
task automatic regs_floor_race(int phase, int live, int old_floor, int new_floor, int backoff);
  logic [31:0] data;
  logic [11:0] offset;
  int          floor_sw;
  int          floor_exp;
  int          live_exp;
  longint      boundary;

  offset = 12'(4 * phase);
  apb_write(BVR_REG_FLOOR + offset, {16'd0, 8'(old_floor), 8'(old_floor)});
  apb_write(BVR_REG_DT_CMD + offset, {16'd0, 8'(live), 8'(live)});
  wait_periods(3);
  prot_expect_reg(BVR_REG_DT_LIVE + offset,
                  {8'(old_floor), 8'(old_floor), 8'(regs_clamp(live, old_floor)),
                   8'(regs_clamp(live, old_floor))}, $sformatf("DT_LIVE %0d before the race", phase));

  floor_sw  = regs_sat205(new_floor);
  floor_exp = regs_sat205(regs_clamp(live, old_floor) + backoff);
  floor_exp = (floor_exp > floor_sw) ? floor_exp : floor_sw;
  live_exp  = regs_clamp(regs_sat205(regs_clamp(regs_clamp(live, old_floor), floor_sw) + backoff),
                         floor_exp);

  // Both land before the next boundary
  prot_wait_boundary();
  boundary = cycle_count;
  wait_cycles(60);
  apb_write(BVR_REG_FLOOR + offset, {16'd0, 8'(new_floor), 8'(new_floor)});
  regs_pulse(1'b0, phase, 3);
  tb_check(cycle_count - boundary < PROT_PERIOD - 40, "floor write and flag ran past the boundary");
  prot_wait_boundary();
  @(negedge clk);
  tb_check(int'(u_dut.bvr_opt_floor_lh[phase*8+:8]) == floor_exp &&
           int'(u_dut.bvr_opt_floor_hl[phase*8+:8]) == floor_exp &&
           int'(u_dut.bvr_opt_dt_lh[phase*8+:8]) == live_exp &&
           int'(u_dut.bvr_opt_dt_hl[phase*8+:8]) == live_exp,
           $sformatf("phase %0d after the boundary: floors %0d/%0d live %0d/%0d, expected %0d and %0d",
                     phase, u_dut.bvr_opt_floor_lh[phase*8+:8], u_dut.bvr_opt_floor_hl[phase*8+:8],
                     u_dut.bvr_opt_dt_lh[phase*8+:8], u_dut.bvr_opt_dt_hl[phase*8+:8], floor_exp,
                     live_exp));
  wait_periods(3);
  prot_expect_reg(BVR_REG_DT_LIVE + offset,
                  {8'(floor_exp), 8'(floor_exp), 8'(live_exp), 8'(live_exp)},
                  $sformatf("DT_LIVE %0d after the race", phase));
  prot_expect_reg(BVR_REG_FLOOR + offset, {16'd0, 8'(floor_sw), 8'(floor_sw)},
                  $sformatf("FLOOR %0d shadow after the race", phase));
endtask

task automatic test_reg_race_floor();
  logic [31:0] data;
  int          backoff;

  prot_start(0);
  apb_read(BVR_REG_DT_CFG, data);
  backoff = int'(data[7:0]);

  // Written floor above the raise, below it, and lowering a standing floor
  regs_floor_race(1, 60, 0, 100, backoff);
  regs_floor_race(2, 60, 0, 30, backoff);
  regs_floor_race(3, 80, 80, 20, backoff);
  tb_check(rail_state(0) == BVR_RAIL_REGULATE, "rail left REGULATE during the races");
endtask

// -----------------------------------------------------------------------------
// Update written mid-period
// -----------------------------------------------------------------------------
// DT_CMD of phase 4 written at spread positions of a period must reach the
// live dead time in the cycle after the next boundary and not before. A write
// completing in the boundary cycle itself waits for the following boundary.
task automatic regs_dt_write_at(int position, int value);
  longint periods_at_write;
  longint change_before;
  longint boundary_write_before;
  bit     in_boundary;

  prot_wait_boundary();
  wait_cycles(position);
  change_before         = regs_live_change_period;
  boundary_write_before = regs_boundary_write_cycle;
  apb_write(BVR_REG_DT_CMD + 12'd16, {16'd0, 8'(value), 8'(value)});
  @(negedge clk);
  periods_at_write = regs_periods;
  in_boundary      = (regs_boundary_write_cycle != boundary_write_before);
  tb_check(in_boundary == (position == int'(PROT_PERIOD) - 2),
           $sformatf("write at cycle %0d: completed in a boundary cycle %0d", position, in_boundary));
  tb_check(regs_live_change_period == change_before, $sformatf("write at cycle %0d: live before the boundary",
                                                  position));
  wait_periods(2);
  tb_check(regs_live_change_period == periods_at_write + 1 && regs_live_change_delay == 1,
           $sformatf("write at cycle %0d: live %0d cycles after boundary %0d, expected 1 after %0d",
                     position, regs_live_change_delay, regs_live_change_period,
                     periods_at_write + 1));
  tb_check(int'(u_dut.bvr_opt_dt_lh[4*8+:8]) == value && int'(u_dut.bvr_opt_dt_hl[4*8+:8]) == value,
           $sformatf("live dead time %0d after the write of %0d", u_dut.bvr_opt_dt_lh[4*8+:8], value));
endtask

task automatic test_reg_mid_period();
  reset_dut(8);
  wait_cycles(8);
  regs_dt_write_at(3, 150);
  regs_dt_write_at(100, 120);
  regs_dt_write_at(200, 90);
  regs_dt_write_at(300, 110);
  regs_dt_write_at(int'(PROT_PERIOD) - 2, 130);
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
`define BVR_REGS_TESTS \
  `BVR_TEST(reg_race_w1c) \
  `BVR_TEST(reg_race_count) \
  `BVR_TEST(reg_race_floor) \
  `BVR_TEST(reg_mid_period)
