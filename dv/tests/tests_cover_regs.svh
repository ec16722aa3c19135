// =============================================================================
// tests_cover_regs.svh : register meetings at the top level through APB
// =============================================================================

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
localparam int CREG_SWEEP       = 14;
localparam int CREG_SETTLE      = 12;
localparam int CREG_SHOOT_PHASE = 5;

// -----------------------------------------------------------------------------
// Event monitors
// -----------------------------------------------------------------------------
// Each holds the cycle of the latest event of its kind, sampled at the rising
// edge that ends the cycle. Tests only read them.
longint creg_boundary_cycle;
longint creg_shoot_cycle;
longint creg_clear_cycle;
longint creg_enable_cycle;
longint creg_irq_rise_cycle;
longint creg_live_change_cycle[6];
longint creg_boundary_write_cycle;
int     creg_boundary_cnt = -1;
logic   creg_irq_q;
logic [7:0] creg_live_q[6];

wire creg_write_done = bvr_psel_i && bvr_penable_i && bvr_pready_o && bvr_pwrite_i &&
                       !bvr_pslverr_o;

always @(posedge clk) begin
  if (u_dut.bvr_dpwm_period === 1'b1) begin
    creg_boundary_cycle <= cycle_count;
    creg_boundary_cnt   <= int'(u_dut.bvr_dpwm_cnt);
  end
  if (|u_dut.bvr_prot_shoot) creg_shoot_cycle <= cycle_count;
  if (creg_write_done && bvr_paddr_i == BVR_REG_IRQ_STATUS && bvr_pstrb_i[0] &&
      bvr_pwdata_i[BVR_IRQ_SHOOT])
    creg_clear_cycle <= cycle_count;
  if (creg_write_done && bvr_paddr_i == BVR_REG_IRQ_ENABLE && bvr_pstrb_i[0] &&
      bvr_pwdata_i[BVR_IRQ_SHOOT])
    creg_enable_cycle <= cycle_count;
  if (creg_write_done && u_dut.bvr_dpwm_period === 1'b1) creg_boundary_write_cycle <= cycle_count;
  creg_irq_q <= bvr_irq_o;
  if (bvr_irq_o === 1'b1 && creg_irq_q !== 1'b1) creg_irq_rise_cycle <= cycle_count;
  for (int p = 0; p < 6; p++) begin
    creg_live_q[p] <= u_dut.bvr_opt_dt_lh[p*8+:8];
    if (u_dut.bvr_opt_dt_lh[p*8+:8] !== creg_live_q[p]) creg_live_change_cycle[p] <= cycle_count;
  end
end

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
// Waits to the falling edge inside the next boundary cycle
task automatic creg_wait_boundary();
  @(negedge clk);
  while (u_dut.bvr_dpwm_period !== 1'b1) @(negedge clk);
endtask

// A write whose access phase falls in the next boundary cycle. The master
// sets up on the falling edge after it is called, so it is called two
// counter values ahead of the boundary.
task automatic creg_write_in_boundary(logic [11:0] addr, logic [31:0] data, string what);
  int     target;
  longint writes_before;
  if (creg_boundary_cnt < 0) creg_wait_boundary();
  @(negedge clk);
  target = (creg_boundary_cnt + BVR_PERIOD_CYCLES - 2) % BVR_PERIOD_CYCLES;
  while (int'(u_dut.bvr_dpwm_cnt) != target) @(negedge clk);
  writes_before = creg_boundary_write_cycle;
  apb_write(addr, data);
  tb_check(creg_boundary_write_cycle != writes_before &&
           creg_boundary_write_cycle == creg_boundary_cycle,
           $sformatf("%s: the write did not complete in a boundary cycle", what));
endtask

// Shoot-through pulse on one phase, long enough to qualify once
task automatic creg_shoot_pulse();
  @(negedge clk);
  inj_shoot[CREG_SHOOT_PHASE] = 1'b1;
  repeat (3) @(negedge clk);
  inj_shoot[CREG_SHOOT_PHASE] = 1'b0;
endtask

function automatic logic [31:0] creg_dt_pair(int value);
  return {16'd0, 8'(value), 8'(value)};
endfunction

// Reset bank of rail 0 with B0 to B2 scaled by num / 16
function automatic logic [31:0] creg_scaled(logic [31:0] word, int num);
  logic signed [15:0] low;
  logic signed [15:0] high;
  low  = $signed(word[15:0]);
  high = $signed(word[31:16]);
  return {16'((int'(high) * num) / 16), 16'((int'(low) * num) / 16)};
endfunction

// COMMIT bit of rail 0 after the boundary that arms the commit. The rail
// holds a new duty command in every phase slot, so the copy has happened half
// a period later, and one commit arms one copy, so the bit stays clear over
// the boundaries that follow.
task automatic creg_commit_done(bit armed, string what);
  logic [31:0] data;
  if (!armed) creg_wait_boundary();
  wait_cycles(BVR_PERIOD_CYCLES / 2);
  apb_read(BVR_REG_COMMIT, data);
  tb_check(data[0] == 1'b0, $sformatf("%s: COMMIT still set half a period after arming", what));
  for (int i = 0; i < 3; i++) begin
    creg_wait_boundary();
    wait_cycles(BVR_PERIOD_CYCLES / 2);
    apb_read(BVR_REG_COMMIT, data);
    tb_check(data[0] == 1'b0, $sformatf("%s: a second copy was armed %0d boundaries later", what,
                                        i + 1));
    apb_read(BVR_REG_STATUS, data);
    tb_check(data[BVR_STATUS_COMMIT_LSB] == 1'b0,
             $sformatf("%s: STATUS shows a commit pending %0d boundaries later", what, i + 1));
  end
endtask

// -----------------------------------------------------------------------------
// Two shadow writes in one period, and DT_CMD across a boundary
// -----------------------------------------------------------------------------
// No rail runs and the optimizer is off, so a DT_CMD value reaches the live
// dead time of its phase at the boundary that loads it, visible from the next
// cycle.
task automatic test_cover_reg_shadow();
  logic [31:0] data;
  longint      change_before;
  longint      period_first;

  reset_dut(8);
  wait_cycles(8);

  // Later of two writes in one period goes live, the earlier never shows
  creg_wait_boundary();
  wait_cycles(40);
  period_first  = creg_boundary_cycle;
  change_before = creg_live_change_cycle[2];
  apb_write(BVR_REG_DT_CMD + 12'd8, creg_dt_pair(100));
  apb_write(BVR_REG_DT_CMD + 12'd8, creg_dt_pair(120));
  tb_check(creg_boundary_cycle == period_first, "the two DT_CMD writes fell in two periods");
  tb_check(creg_live_change_cycle[2] == change_before && int'(u_dut.bvr_opt_dt_lh[2*8+:8]) == 205,
           "DT_CMD 2 live before the boundary");
  creg_wait_boundary();
  wait_cycles(4);
  tb_check(creg_live_change_cycle[2] == creg_boundary_cycle + 1,
           $sformatf("DT_CMD 2 live %0d cycles after the boundary, expected 1",
                     creg_live_change_cycle[2] - creg_boundary_cycle));
  tb_check(int'(u_dut.bvr_opt_dt_lh[2*8+:8]) == 120 && int'(u_dut.bvr_opt_dt_hl[2*8+:8]) == 120,
           $sformatf("DT_CMD 2 live %0d/%0d after two writes, expected the later 120",
                     u_dut.bvr_opt_dt_lh[2*8+:8], u_dut.bvr_opt_dt_hl[2*8+:8]));
  apb_read(BVR_REG_DT_LIVE + 12'd8, data);
  tb_check(data[15:0] == 16'h7878, $sformatf("DT_LIVE 2 reads 0x%08h", data));
  apb_read(BVR_REG_DT_CMD + 12'd8, data);
  tb_check(data == creg_dt_pair(120), $sformatf("DT_CMD 2 reads 0x%08h", data));

  // A value written before a boundary is loaded there, and a second one
  // completing in the boundary cycle is loaded at the next boundary
  creg_wait_boundary();
  wait_cycles(60);
  apb_write(BVR_REG_DT_CMD + 12'd12, creg_dt_pair(90));
  creg_write_in_boundary(BVR_REG_DT_CMD + 12'd12, creg_dt_pair(150), "DT_CMD 3");
  wait_cycles(4);
  tb_check(creg_live_change_cycle[3] == creg_boundary_cycle + 1 &&
           int'(u_dut.bvr_opt_dt_lh[3*8+:8]) == 90,
           $sformatf("DT_CMD 3 live %0d, %0d cycles after the boundary, expected 90 after 1",
                     u_dut.bvr_opt_dt_lh[3*8+:8], creg_live_change_cycle[3] - creg_boundary_cycle));
  apb_read(BVR_REG_STATUS, data);
  tb_check(data[BVR_STATUS_UPDATE_PENDING], "UPDATE_PENDING clear before the second value loaded");
  creg_wait_boundary();
  wait_cycles(4);
  tb_check(creg_live_change_cycle[3] == creg_boundary_cycle + 1 &&
           int'(u_dut.bvr_opt_dt_lh[3*8+:8]) == 150 && int'(u_dut.bvr_opt_dt_hl[3*8+:8]) == 150,
           $sformatf("DT_CMD 3 live %0d, %0d cycles after the next boundary, expected 150 after 1",
                     u_dut.bvr_opt_dt_lh[3*8+:8], creg_live_change_cycle[3] - creg_boundary_cycle));
  apb_read(BVR_REG_STATUS, data);
  tb_check(!data[BVR_STATUS_UPDATE_PENDING], "UPDATE_PENDING set after both values loaded");
endtask

// -----------------------------------------------------------------------------
// IRQ_STATUS clear and IRQ_ENABLE write meeting a new SHOOT event
// -----------------------------------------------------------------------------
// A write of one clears the bit unless an event of the same bit comes in the
// same cycle or later, because the set wins. An enable raises the output one
// cycle after both the enable and the status bit are in place. The sweeps
// must each meet the same-cycle case.
task automatic test_cover_reg_irq();
  logic [31:0] data;
  int          distance;
  int          same_cycle;
  int          earlier;
  int          later;
  longint      rise_expected;

  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_IRQ_ENABLE, 32'd0);
  apb_write(BVR_REG_IRQ_STATUS, BVR_MASK_IRQ);

  // Clear meeting a set
  same_cycle = 0;
  earlier    = 0;
  later      = 0;
  for (int offset = 0; offset < CREG_SWEEP; offset++) begin
    creg_shoot_pulse();
    wait_cycles(CREG_SETTLE);
    apb_read(BVR_REG_IRQ_STATUS, data);
    tb_check(data[BVR_IRQ_SHOOT], $sformatf("clear offset %0d: SHOOT not set by the first event",
                                            offset));
    fork
      begin
        wait_cycles(offset);
        apb_write(BVR_REG_IRQ_STATUS, 32'd1 << BVR_IRQ_SHOOT);
      end
      creg_shoot_pulse();
    join
    wait_cycles(CREG_SETTLE);
    distance = int'(creg_shoot_cycle - creg_clear_cycle);
    apb_read(BVR_REG_IRQ_STATUS, data);
    tb_check(data[BVR_IRQ_SHOOT] == (distance >= 0),
             $sformatf("clear offset %0d: event %0d cycles after the clear, SHOOT reads %0d",
                       offset, distance, data[BVR_IRQ_SHOOT]));
    if (distance == 0) same_cycle++;
    else if (distance < 0) earlier++;
    else later++;
    apb_write(BVR_REG_IRQ_STATUS, 32'd1 << BVR_IRQ_SHOOT);
    apb_read(BVR_REG_IRQ_STATUS, data);
    tb_check(!data[BVR_IRQ_SHOOT], $sformatf("clear offset %0d: SHOOT set after the last clear",
                                             offset));
  end
  $display("[%0d] IRQ_STATUS clear: %0d same-cycle, %0d earlier, %0d later events", cycle_count,
           same_cycle, earlier, later);
  tb_check(same_cycle > 0 && earlier > 0 && later > 0, "the clear sweep missed a case");

  // Enable meeting a set
  same_cycle = 0;
  earlier    = 0;
  later      = 0;
  for (int offset = 0; offset < CREG_SWEEP; offset++) begin
    tb_check(bvr_irq_o === 1'b0, $sformatf("enable offset %0d: interrupt high at the start",
                                           offset));
    fork
      begin
        wait_cycles(offset);
        apb_write(BVR_REG_IRQ_ENABLE, 32'd1 << BVR_IRQ_SHOOT);
      end
      creg_shoot_pulse();
    join
    wait_cycles(CREG_SETTLE);
    distance      = int'(creg_shoot_cycle - creg_enable_cycle);
    rise_expected = ((creg_shoot_cycle > creg_enable_cycle) ? creg_shoot_cycle :
                     creg_enable_cycle) + 1;
    tb_check(bvr_irq_o === 1'b1 && creg_irq_rise_cycle == rise_expected,
             $sformatf("enable offset %0d: event %0d cycles after the enable, rise %0d cycles late",
                       offset, distance, creg_irq_rise_cycle - rise_expected));
    if (distance == 0) same_cycle++;
    else if (distance < 0) earlier++;
    else later++;
    apb_write(BVR_REG_IRQ_ENABLE, 32'd0);
    apb_write(BVR_REG_IRQ_STATUS, 32'd1 << BVR_IRQ_SHOOT);
    wait_cycles(2);
  end
  $display("[%0d] IRQ_ENABLE write: %0d same-cycle, %0d earlier, %0d later events", cycle_count,
           same_cycle, earlier, later);
  tb_check(same_cycle > 0 && earlier > 0 && later > 0, "the enable sweep missed a case");
endtask

// -----------------------------------------------------------------------------
// COMMIT while pending and while arming, coefficient write in a commit
// -----------------------------------------------------------------------------
// Rail 0 regulates, so the copy follows the first duty command held after the
// boundary that arms the commit. The compensator reference model checks every
// duty command against the bank that the copy must have taken.
task automatic test_cover_reg_commit();
  logic [31:0] data;
  logic [31:0] coef01;
  logic [31:0] coef23;
  longint      period_first;
  int          switches;

  if (!u_dut.u_comp_ref.enabled) tb_fail("cover_reg_commit needs +COMP_REF");
  reset_dut(8);
  wait_cycles(8);
  set_load(0, 10.0);
  start_rail(0, 800);
  wait_periods(20);
  apb_read(rail_reg(0, BVR_RREG_COEF01), coef01);
  apb_read(rail_reg(0, BVR_RREG_COEF23), coef23);
  switches = u_dut.u_comp_ref.bank_switches;

  // Second commit while pending, coefficient writes before and after it
  creg_wait_boundary();
  wait_cycles(30);
  period_first = creg_boundary_cycle;
  apb_write(rail_reg(0, BVR_RREG_COEF01), creg_scaled(coef01, 15));
  apb_write(BVR_REG_COMMIT, 32'd1);
  apb_read(BVR_REG_COMMIT, data);
  tb_check(data[0], "COMMIT not pending after the write");
  apb_write(BVR_REG_COMMIT, 32'd1);
  apb_write(rail_reg(0, BVR_RREG_COEF23), {coef23[31:16], creg_scaled(coef23, 15) [15:0]});
  apb_read(BVR_REG_STATUS, data);
  tb_check(data[BVR_STATUS_COMMIT_LSB], "STATUS shows no commit pending");
  tb_check(creg_boundary_cycle == period_first, "the commit writes fell in two periods");
  creg_commit_done(1'b0, "commit while pending");

  // Commit completing in the cycle that arms a pending commit
  apb_write(rail_reg(0, BVR_RREG_COEF01), coef01);
  apb_write(rail_reg(0, BVR_RREG_COEF23), coef23);
  apb_write(BVR_REG_COMMIT, 32'd1);
  creg_write_in_boundary(BVR_REG_COMMIT, 32'd1, "COMMIT");
  creg_commit_done(1'b1, "commit in the arming cycle");

  wait_periods(10);
  tb_check(rail_state(0) == BVR_RAIL_REGULATE, "rail 0 left REGULATE");
  tb_check(u_dut.u_comp_ref.bank_switches - switches == 2,
           $sformatf("%0d bank copies seen by the compensator model, expected 2",
                     u_dut.u_comp_ref.bank_switches - switches));
  $display("[%0d] commit meetings: %0d duty commands compared", cycle_count,
           u_dut.u_comp_ref.checked_cnt);
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
`BVR_TEST(cover_reg_shadow)
`BVR_TEST(cover_reg_irq)
`BVR_TEST(cover_reg_commit)
