// =============================================================================
// tests_iph_lead.svh : pre-start current requests across IPH_LEAD changes
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
localparam int  IPH_SETTLE        = 20;
localparam int  IPH_AFTER         = 6;
localparam int  IPH_WRITE_CNT     = 150;
localparam int  IPH_START_GAP     = 8;
localparam int  IPH_SHED_LIMIT    = 6;
localparam int  IPH_MV[2]         = '{800, 1000};
localparam real IPH_AMPS_SIX      = 20.0;
localparam real IPH_AMPS_TWO[2]   = '{15.0, 8.0};
localparam int  IPH_PHASE_REJ_LOW = 2;

// -----------------------------------------------------------------------------
// Request monitor
// -----------------------------------------------------------------------------
// A request while the high side is on is the mid-pulse one, and any other is
// a pre-start request. Every lead used here is shorter than the low-side
// interval, so the pre-start request of a start falls between the end of the
// previous pulse and the start. A pulse begins a switching start when the
// low side fell within IPH_START_GAP cycles before it, and a first start
// after OFF otherwise.
bit         iph_on;
int         iph_pre_seen [6];
int         iph_mid_seen [6];
bit         iph_armed    [6];
longint     iph_ls_fall  [6];
longint     iph_hs_rise  [6];
int         iph_starts   [6];
int         iph_first    [6];
int         iph_doubles;
int         iph_misses;
int         iph_mid_errors;
int         iph_lead_shadow;
int         iph_lead_live;
int         iph_lead_changes;
logic [5:0] iph_hs_q;
logic [5:0] iph_ls_q;

initial iph_on = 1'b0;

function automatic string iph_when(longint cycle);
  return $sformatf("cycle %0d (count %0d)", cycle, u_dut.bvr_dpwm_cnt);
endfunction

function automatic void iph_pulse_begins(int p);
  if (!iph_armed[p]) return;
  if (cycle_count - iph_ls_fall[p] <= longint'(IPH_START_GAP)) begin
    iph_starts[p]++;
    if (iph_pre_seen[p] > 1) iph_doubles++;
    if (iph_pre_seen[p] == 0) iph_misses++;
    tb_check(iph_pre_seen[p] == 1,
             $sformatf("phase %0d: start before the pulse at %s had %0d pre-start requests (IPH_LEAD %0d)",
                       p, iph_when(cycle_count), iph_pre_seen[p], iph_lead_live));
  end else begin
    iph_first[p]++;
    tb_check(iph_pre_seen[p] <= 1,
             $sformatf("phase %0d: first start after OFF at %s had %0d pre-start requests", p,
                       iph_when(cycle_count), iph_pre_seen[p]));
  end
endfunction

function automatic void iph_pulse_ends(int p);
  if (iph_armed[p] && iph_mid_seen[p] != 1) begin
    iph_mid_errors++;
    tb_check(1'b0, $sformatf("phase %0d: pulse ending at %s held %0d mid-pulse requests", p,
                             iph_when(cycle_count), iph_mid_seen[p]));
  end
  iph_mid_seen[p] = 0;
  iph_pre_seen[p] = 0;
  iph_armed[p]    = 1'b1;
endfunction

// The live IPH_LEAD follows PWM_CFG writes at the boundary after the one in
// which they complete.
always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    iph_lead_shadow = int'(BVR_RST_IPH_LEAD);
    iph_lead_live   = int'(BVR_RST_IPH_LEAD);
  end else begin
    if (u_dut.bvr_dpwm_period === 1'b1 && iph_lead_shadow != iph_lead_live) begin
      iph_lead_live = iph_lead_shadow;
      if (iph_on) iph_lead_changes++;
    end
    if (bvr_psel_i && bvr_penable_i && bvr_pready_o && bvr_pwrite_i && !bvr_pslverr_o &&
        bvr_paddr_i == BVR_REG_PWM_CFG && bvr_pstrb_i[2])
      iph_lead_shadow = int'(bvr_pwdata_i[BVR_PWM_IPH_LEAD_LSB+:8]);
  end
end

always @(negedge clk) begin
  if (rst_n === 1'b1 && iph_on) begin
    for (int p = 0; p < 6; p++) begin
      if (bvr_iph_req_o[p]) begin
        if (bvr_gate_hs_o[p]) iph_mid_seen[p]++;
        else iph_pre_seen[p]++;
      end
      if (iph_ls_q[p] && !bvr_gate_ls_o[p]) iph_ls_fall[p] = cycle_count;
      if (bvr_gate_hs_o[p] && !iph_hs_q[p]) begin
        iph_hs_rise[p] = cycle_count;
        iph_pulse_begins(p);
      end
      if (!bvr_gate_hs_o[p] && iph_hs_q[p]) iph_pulse_ends(p);
    end
  end
  iph_hs_q = bvr_gate_hs_o;
  iph_ls_q = bvr_gate_ls_o;
end

// -----------------------------------------------------------------------------
// Steps
// -----------------------------------------------------------------------------
logic [31:0] iph_pwm_cfg;

task automatic iph_rails_start(int first_lead);
  logic [31:0] data;
  reset_dut(8);
  wait_cycles(8);
  apb_read(BVR_REG_PWM_CFG, iph_pwm_cfg);
  iph_pwm_cfg[BVR_PWM_IPH_LEAD_LSB+:8] = 8'(first_lead);
  apb_write(BVR_REG_PWM_CFG, iph_pwm_cfg);
  wait_periods(2);
  if (RAILS == 2) begin
    for (int r = 0; r < 2; r++) begin
      set_load(r, IPH_AMPS_TWO[r]);
      two_enable(r, IPH_MV[r]);
    end
    two_wait_regulate(2'b11, IPH_MV[1]);
  end else begin
    set_load(0, IPH_AMPS_SIX);
    start_rail(0, IPH_MV[0]);
  end
  wait_periods(IPH_SETTLE);
  apb_write(BVR_REG_CNT_CLEAR, 32'd1);

  // Monitoring from a boundary
  @(negedge clk);
  while (u_dut.bvr_dpwm_period !== 1'b1) @(negedge clk);
  tb_check(iph_lead_live == first_lead,
           $sformatf("IPH_LEAD %0d live before monitoring, expected %0d", iph_lead_live, first_lead));
  for (int p = 0; p < 6; p++) begin
    iph_pre_seen[p] = 0;
    iph_mid_seen[p] = 0;
    iph_armed[p]    = 1'b0;
    iph_ls_fall[p]  = -1;
    iph_hs_rise[p]  = cycle_count;
    iph_starts[p]   = 0;
    iph_first[p]    = 0;
  end
  iph_doubles      = 0;
  iph_misses       = 0;
  iph_mid_errors   = 0;
  iph_lead_changes = 0;
  iph_hs_q         = bvr_gate_hs_o;
  iph_ls_q         = bvr_gate_ls_o;
  iph_on           = 1'b1;
endtask

// Faults, rail states, phase-current rejects and idle phases
task automatic iph_check(string where, bit [5:0] switching);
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
  for (int c = IPH_PHASE_REJ_LOW; c < IPH_PHASE_REJ_LOW + 6; c++) begin
    apb_read(BVR_REG_REJ_CNT + 12'(4 * c), data);
    tb_check(data == 32'd0, $sformatf("%s: REJ_CNT of channel %0d reads %0d", where, c, data));
  end
  for (int p = 0; p < 6; p++)
    if (switching[p])
      tb_check(cycle_count - iph_hs_rise[p] <= 2 * BVR_PERIOD_CYCLES,
               $sformatf("%s: phase %0d high side idle for %0d cycles", where, p,
                         cycle_count - iph_hs_rise[p]));
endtask

// Write in mid-period, then wait for it to go live and run a few periods
task automatic iph_write_at_mid(logic [11:0] addr, logic [31:0] data);
  @(negedge clk);
  while (int'(u_dut.bvr_dpwm_cnt) != IPH_WRITE_CNT) @(negedge clk);
  apb_write(addr, data);
endtask

task automatic iph_lead_step(int value, string name);
  longint issued;
  int     previous;
  previous = iph_lead_live;
  iph_pwm_cfg[BVR_PWM_IPH_LEAD_LSB+:8] = 8'(value);
  iph_write_at_mid(BVR_REG_PWM_CFG, iph_pwm_cfg);
  issued = cycle_count;
  while (iph_lead_live != value) begin
    @(negedge clk);
    if (cycle_count > issued + 2 * BVR_PERIOD_CYCLES)
      tb_fail($sformatf("%s: IPH_LEAD %0d never went live", name, value));
  end
  $display("[%0d] %s: IPH_LEAD %0d to %0d live", cycle_count, name, previous, value);
  wait_periods(IPH_AFTER);
  iph_check($sformatf("%s, IPH_LEAD %0d to %0d", name, previous, value), 6'h3F);
endtask

// FORCE_N of one rail, waiting for the active count to follow
task automatic iph_force_step(int rail, int count, int expect_n, string name);
  logic [31:0] data;
  longint      issued;
  bit   [5:0]  switching;
  apb_read(rail_reg(rail, BVR_RREG_SHED), data);
  data[BVR_SHED_FORCE_N_LSB+:3] = 3'(count);
  iph_write_at_mid(rail_reg(rail, BVR_RREG_SHED), data);
  issued = cycle_count;
  while (int'(u_dut.bvr_seq_nactive[rail*3+:3]) != expect_n) begin
    @(negedge clk);
    if (cycle_count > issued + longint'(IPH_SHED_LIMIT) * BVR_PERIOD_CYCLES)
      tb_fail($sformatf("%s: rail %0d never reached %0d phases", name, rail, expect_n));
  end
  $display("[%0d] %s: rail %0d at %0d phases, IPH_LEAD %0d", cycle_count, name, rail, expect_n,
           iph_lead_live);
  wait_periods(IPH_AFTER);
  switching = u_dut.bvr_seq_phase_on;
  iph_check($sformatf("%s, rail %0d at %0d phases", name, rail, expect_n), switching);
endtask

task automatic iph_finish(string name, int changes);
  int total;
  iph_on = 1'b0;
  total  = 0;
  for (int p = 0; p < 6; p++) begin
    total += iph_starts[p];
    tb_check(iph_starts[p] > 0, $sformatf("%s: no start of phase %0d seen", name, p));
  end
  $display("RESULT %s: %0d starts, %0d with two or more pre-start requests, %0d with none, %0d pulses without one mid-pulse request, %0d first starts after OFF, %0d IPH_LEAD changes",
           name, total, iph_doubles, iph_misses, iph_mid_errors,
           iph_first[0] + iph_first[1] + iph_first[2] + iph_first[3] + iph_first[4] + iph_first[5],
           iph_lead_changes);
  tb_check(iph_lead_changes >= changes,
           $sformatf("%s: %0d IPH_LEAD changes live, expected %0d", name, iph_lead_changes,
                     changes));
endtask

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
// Phase 1 starts at count 53. IPH_LEAD 60 places its request at count 313 of
// the period before, and 50 at count 3, so both changes cross the boundary.
// Five phases move it to count 64 with IPH_LEAD still 60, and back.
task automatic test_iph_lead_steps();
  iph_rails_start(60);
  iph_lead_step(50, "iph_lead_steps");
  iph_lead_step(60, "iph_lead_steps");
  iph_force_step(0, 5, 5, "iph_lead_steps");
  iph_force_step(0, 0, 6, "iph_lead_steps");
  iph_lead_step(50, "iph_lead_steps");
  iph_lead_step(60, "iph_lead_steps");
  tb_check(iph_first[5] > 0, "iph_lead_steps: phase 5 never restarted after the shed");
  iph_finish("iph_lead_steps", 4);
endtask

// Rail A phase 1 starts at count 80 and rail B phase 4 at count 40. IPH_LEAD
// 90 and 70 place the rail A request either side of the boundary, and 50 and
// 30 the rail B one. Three rail A phases move phase 1 to count 106 with
// IPH_LEAD 90, and back.
task automatic test_iph_lead_steps_two();
  iph_rails_start(90);
  iph_lead_step(70, "iph_lead_steps_two");
  iph_lead_step(90, "iph_lead_steps_two");
  iph_force_step(0, 3, 3, "iph_lead_steps_two");
  iph_force_step(0, 0, 4, "iph_lead_steps_two");
  iph_lead_step(50, "iph_lead_steps_two");
  iph_lead_step(30, "iph_lead_steps_two");
  iph_lead_step(50, "iph_lead_steps_two");
  tb_check(iph_first[3] > 0, "iph_lead_steps_two: phase 3 never restarted after the shed");
  iph_finish("iph_lead_steps_two", 5);
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
if (RAILS == 1) begin : g_iph_lead_6p_tests
  `BVR_TEST(iph_lead_steps)
end

if (RAILS == 2) begin : g_iph_lead_4p2_tests
  `BVR_TEST(iph_lead_steps_two)
end
