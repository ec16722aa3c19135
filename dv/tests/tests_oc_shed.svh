// =============================================================================
// tests_oc_shed.svh : overcurrent cut in the last pulse of a shed phase
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
localparam int     OC_SHED_MV[2]        = '{800, 1000};
localparam real    OC_SHED_AMPS_SIX     = 20.0;
localparam real    OC_SHED_AMPS_TWO[2]  = '{15.0, 8.0};
localparam int     OC_SHED_SETTLE       = 20;
localparam int     OC_SHED_HOLD         = 200;
localparam int     OC_SHED_POLL         = 10;
localparam longint OC_SHED_WINDUP_LIMIT = 3_000_000;
localparam int     OC_SHED_ERR_CODE     = -3;
localparam int     OC_SHED_CODE         = 450;
localparam longint OC_SHED_CUT_LATENCY  = 2;
localparam int     OC_SHED_START_CNT    = 150;
localparam int     OC_SHED_FORCE_CNT    = 10;
localparam int     OC_SHED_AFTER        = 4;
localparam longint OC_SHED_NONE         = -1;
localparam longint OC_SHED_TICK_CYC     = 64'(BVR_TICKS_PER_CYC);
localparam longint OC_SHED_PERIOD       = 64'(BVR_PERIOD_CYCLES);

// -----------------------------------------------------------------------------
// Monitor of the phase under test
// -----------------------------------------------------------------------------
// A cycle is named by cycle_count as read during it, so an edge seen at the
// rising edge that ends cycle c lies at tick 32 c plus its fine code.
bit          oc_shed_rec;
int          oc_shed_phase;
logic [11:0] oc_shed_shed_addr;
logic        oc_shed_hs_q;
logic        oc_shed_ls_q;
logic        oc_shed_on_q;
longint      oc_shed_boundary[$];
longint      oc_shed_hs_on[$];
longint      oc_shed_hs_off[$];
longint      oc_shed_ls_on[$];
longint      oc_shed_req[$];
bit          oc_shed_req_hs[$];
longint      oc_shed_vld[$];
int          oc_shed_vld_code[$];
bit          oc_shed_vld_on[$];
longint      oc_shed_on_fall[$];
longint      oc_shed_on_rise[$];
longint      oc_shed_write;

initial begin
  oc_shed_rec       = 1'b0;
  oc_shed_phase     = 0;
  oc_shed_shed_addr = '0;
  oc_shed_write     = OC_SHED_NONE;
end

always @(posedge clk) begin
  if (oc_shed_rec) begin
    longint base;
    base = OC_SHED_TICK_CYC * cycle_count;
    if (u_dut.bvr_dpwm_period === 1'b1) oc_shed_boundary.push_back(cycle_count);
    if (!oc_shed_hs_q && bvr_gate_hs_o[oc_shed_phase])
      oc_shed_hs_on.push_back(base + longint'(bvr_fine_hs_o[oc_shed_phase*5+:5]));
    if (oc_shed_hs_q && !bvr_gate_hs_o[oc_shed_phase])
      oc_shed_hs_off.push_back(base + longint'(bvr_fine_hs_o[oc_shed_phase*5+:5]));
    if (!oc_shed_ls_q && bvr_gate_ls_o[oc_shed_phase])
      oc_shed_ls_on.push_back(base + longint'(bvr_fine_ls_o[oc_shed_phase*5+:5]));
    if (bvr_iph_req_o[oc_shed_phase]) begin
      oc_shed_req.push_back(cycle_count);
      oc_shed_req_hs.push_back(bvr_gate_hs_o[oc_shed_phase]);
    end
    if (bvr_iph_vld_i[oc_shed_phase]) begin
      oc_shed_vld.push_back(cycle_count);
      oc_shed_vld_code.push_back(int'($signed(bvr_iph_data_i[oc_shed_phase*10+:10])));
      oc_shed_vld_on.push_back(u_dut.bvr_seq_phase_on[oc_shed_phase]);
    end
    if (oc_shed_on_q && !u_dut.bvr_seq_phase_on[oc_shed_phase]) oc_shed_on_fall.push_back(cycle_count);
    if (!oc_shed_on_q && u_dut.bvr_seq_phase_on[oc_shed_phase]) oc_shed_on_rise.push_back(cycle_count);
    if (bvr_psel_i && bvr_penable_i && bvr_pready_o && bvr_pwrite_i &&
        bvr_paddr_i == oc_shed_shed_addr)
      oc_shed_write = cycle_count;
  end
  oc_shed_hs_q = bvr_gate_hs_o[oc_shed_phase];
  oc_shed_ls_q = bvr_gate_ls_o[oc_shed_phase];
  oc_shed_on_q = u_dut.bvr_seq_phase_on[oc_shed_phase];
end

task automatic oc_shed_clear();
  oc_shed_boundary.delete();
  oc_shed_hs_on.delete();
  oc_shed_hs_off.delete();
  oc_shed_ls_on.delete();
  oc_shed_req.delete();
  oc_shed_req_hs.delete();
  oc_shed_vld.delete();
  oc_shed_vld_code.delete();
  oc_shed_vld_on.delete();
  oc_shed_on_fall.delete();
  oc_shed_on_rise.delete();
  oc_shed_write = OC_SHED_NONE;
endtask

// First entry after a value, and last entry before one
function automatic int oc_shed_first_after(longint list[$], longint value);
  foreach (list[i]) if (list[i] > value) return i;
  return -1;
endfunction

function automatic longint oc_shed_last_before(longint list[$], longint value);
  longint found;
  found = OC_SHED_NONE;
  foreach (list[i]) if (list[i] < value) found = list[i];
  return found;
endfunction

function automatic int oc_shed_count_between(longint list[$], longint low, longint high);
  int count;
  count = 0;
  foreach (list[i]) if (list[i] >= low && list[i] < high) count++;
  return count;
endfunction

// -----------------------------------------------------------------------------
// Steps
// -----------------------------------------------------------------------------
// Boundaries recorded after a cycle, waited for until there are enough
task automatic oc_shed_wait_boundary(longint after, int nth, output longint boundary);
  int     index;
  longint limit;
  limit = cycle_count + 64'(nth + 1) * OC_SHED_PERIOD;
  forever begin
    @(negedge clk);
    index = oc_shed_first_after(oc_shed_boundary, after);
    if (index >= 0 && oc_shed_boundary.size() > index + nth - 1) begin
      boundary = oc_shed_boundary[index+nth-1];
      return;
    end
    if (cycle_count > limit) tb_fail($sformatf("no period boundary seen after cycle %0d", after));
  end
endtask

task automatic oc_shed_check_running(string where);
  logic [31:0] data;
  for (int r = 0; r < RAILS; r++) begin
    apb_read((r != 0) ? BVR_REG_FAULT1 : BVR_REG_FAULT0, data);
    if (data != 32'd0) tb_fail($sformatf("%s: FAULT%0d reads 0x%02h", where, r, data));
    if (rail_state(r) != BVR_RAIL_REGULATE)
      tb_fail($sformatf("%s: rail %0d in state %0d", where, r, rail_state(r)));
  end
endtask

// Rails up, then the error converter of the rail under test pinned low so
// that its duty winds up to UMAX and every pulse runs across the boundary
task automatic oc_shed_start(int rail, string name);
  logic [31:0] data;
  reset_dut(8);
  wait_cycles(8);
  if (RAILS == 2) begin
    for (int r = 0; r < 2; r++) begin
      set_load(r, OC_SHED_AMPS_TWO[r]);
      two_enable(r, OC_SHED_MV[r]);
    end
    two_wait_regulate(2'b11, OC_SHED_MV[1]);
  end else begin
    set_load(0, OC_SHED_AMPS_SIX);
    start_rail(0, OC_SHED_MV[0]);
  end
  wait_periods(OC_SHED_SETTLE);
  oc_shed_check_running($sformatf("%s, before the windup", name));

  // The frozen-converter check would fault the rail on the pinned code.
  apb_write(BVR_REG_FE_ERR_FROZEN, 32'd0);
  u_err_adc.stuck_code[rail] = OC_SHED_ERR_CODE;
  u_err_adc.stuck_en[rail]   = 1'b1;
  forever begin
    apb_read(rail_reg(rail, BVR_RREG_DUTY), data);
    if (data[13:0] == BVR_RST_UMAX) break;
    if (cycle_count > OC_SHED_WINDUP_LIMIT)
      tb_fail($sformatf("%s: duty %0d never reached UMAX %0d", name, data[13:0], BVR_RST_UMAX));
    wait_periods(OC_SHED_POLL);
  end
  $display("[%0d] %s: rail %0d duty at UMAX %0d, output %.3f V", cycle_count, name, rail,
           BVR_RST_UMAX, u_plant.vout[rail]);
  wait_periods(OC_SHED_HOLD);
  oc_shed_check_running($sformatf("%s, at UMAX", name));
  $display("[%0d] %s: output %.3f V, phase currents %.2f %.2f %.2f %.2f %.2f %.2f A", cycle_count,
           name, u_plant.vout[rail], u_plant.il[0], u_plant.il[1], u_plant.il[2], u_plant.il[3],
           u_plant.il[4], u_plant.il[5]);
endtask

// One mid-pulse sample above OC_LIMIT in the pulse of the last phase of the
// rail that runs across a boundary. With shed set, FORCE_N sheds that phase
// at the second boundary after the write completes, because the write goes
// live at the first and FORCE_N is used from the one after it.
task automatic oc_shed_case(int rail, int phase, int full, bit shed, string name);
  logic [31:0] data;
  logic [31:0] cuts_before;
  logic [31:0] cuts_after;
  logic [31:0] irq;
  string       what;
  int          dt_hl;
  int          index;
  int          req_index;
  int          vld_index;
  longint      boundary;
  longint      boundary_tick;
  longint      hs_on;
  longint      hs_off;
  longint      ls_on;
  longint      req;
  longint      vld;
  longint      fall;

  if (shed) what = $sformatf("%s, phase %0d shed", name, phase);
  else what = $sformatf("%s, phase %0d switching", name, phase);
  apb_read(BVR_REG_DT_LIVE + 12'(4 * phase), data);
  dt_hl = int'(data[15:8]);
  apb_write(BVR_REG_IRQ_STATUS, 32'd1 << BVR_IRQ_OC_CUT);
  apb_read(BVR_REG_OC_CNT, cuts_before);

  // Recording from mid-period, then the boundary of the case
  oc_shed_phase     = phase;
  oc_shed_shed_addr = rail_reg(rail, BVR_RREG_SHED);
  edge_wait_cnt(OC_SHED_START_CNT);
  oc_shed_clear();
  oc_shed_rec = 1'b1;
  if (shed) begin
    apb_read(rail_reg(rail, BVR_RREG_SHED), data);
    data[BVR_SHED_FORCE_N_LSB+:3] = 3'(full - 1);
    data[BVR_SHED_AUTO_LSB]       = 1'b0;
    apb_write(rail_reg(rail, BVR_RREG_SHED), data);
    if (oc_shed_write == OC_SHED_NONE) tb_fail($sformatf("%s: SHED write not seen", what));
    oc_shed_wait_boundary(oc_shed_write, 2, boundary);
  end else begin
    oc_shed_wait_boundary(cycle_count, 1, boundary);
  end

  // Forced sample, answering the next request of the phase
  @(negedge clk);
  while (cycle_count < boundary + longint'(OC_SHED_FORCE_CNT)) @(negedge clk);
  u_iph_adc.force_code(phase, OC_SHED_CODE, 1);
  wait_periods(OC_SHED_AFTER);
  oc_shed_rec = 1'b0;
  u_iph_adc.force_code(phase, 0, 0);
  apb_read(BVR_REG_OC_CNT, cuts_after);
  apb_read(BVR_REG_IRQ_STATUS, irq);
  apb_read(BVR_REG_STATUS, data);

  // Phase set at the boundary
  boundary_tick = OC_SHED_TICK_CYC * boundary;
  if (shed) begin
    if (oc_shed_on_fall.size() != 1 || oc_shed_on_rise.size() != 0)
      tb_fail($sformatf("%s: phase enable fell %0d and rose %0d times", what,
                        oc_shed_on_fall.size(), oc_shed_on_rise.size()));
    fall = oc_shed_on_fall[0];
    $display("RESULT %s: FORCE_N %0d written in cycle %0d, boundary in cycle %0d, phase enable low from cycle %0d",
             what, full - 1, oc_shed_write, boundary, fall);
    if (fall < boundary || fall > boundary + 1)
      tb_fail($sformatf("%s: phase left the switching set in cycle %0d, FORCE_N acts at the boundary in cycle %0d",
                        what, fall, boundary));
    tb_check(int'(data[BVR_STATUS_N_LSB+BVR_STATUS_N_STEP*rail+:3]) == full - 1,
             $sformatf("%s: STATUS shows %0d phases on rail %0d, expected %0d", what,
                       data[BVR_STATUS_N_LSB+BVR_STATUS_N_STEP*rail+:3], rail, full - 1));
  end else begin
    fall = OC_SHED_NONE;
    if (oc_shed_on_fall.size() != 0)
      tb_fail($sformatf("%s: phase left the switching set in cycle %0d", what, oc_shed_on_fall[0]));
  end

  // The pulse runs across the boundary
  hs_on = oc_shed_last_before(oc_shed_hs_on, boundary_tick);
  if (hs_on == OC_SHED_NONE)
    tb_fail($sformatf("%s: case not reached, no pulse started before the boundary", what));
  if (oc_shed_count_between(oc_shed_hs_off, hs_on, boundary_tick + OC_SHED_TICK_CYC * 2) != 0)
    tb_fail($sformatf("%s: case not reached, the pulse from count %0d ends before the boundary",
                      what, hs_on / OC_SHED_TICK_CYC - boundary + OC_SHED_PERIOD));

  // Its mid-pulse request, answered by the forced code after the boundary
  req_index = oc_shed_first_after(oc_shed_req, hs_on / OC_SHED_TICK_CYC);
  if (req_index < 0) tb_fail($sformatf("%s: case not reached, no request in the pulse", what));
  req = oc_shed_req[req_index];
  if (!oc_shed_req_hs[req_index] || req <= boundary + 1)
    tb_fail($sformatf("%s: case not reached, first request of the pulse at count %0d with HS %0d",
                      what, req - boundary, oc_shed_req_hs[req_index]));
  vld_index = oc_shed_first_after(oc_shed_vld, req);
  if (vld_index < 0) tb_fail($sformatf("%s: case not reached, mid-pulse request never answered", what));
  vld = oc_shed_vld[vld_index];
  if (oc_shed_vld_code[vld_index] != OC_SHED_CODE)
    tb_fail($sformatf("%s: case not reached, mid-pulse sample reads %0d, forced %0d", what,
                      oc_shed_vld_code[vld_index], OC_SHED_CODE));
  if (oc_shed_vld_on[vld_index] == shed)
    tb_fail($sformatf("%s: case not reached, phase enable %0d at the sample valid in cycle %0d",
                      what, oc_shed_vld_on[vld_index], vld));
  $display("RESULT %s: HS on from count %0d of the period before, request at count %0d, valid at count %0d",
           what, hs_on / OC_SHED_TICK_CYC - boundary + OC_SHED_PERIOD, req - boundary,
           vld - boundary);

  // Cut and count
  index  = oc_shed_first_after(oc_shed_hs_off, hs_on);
  hs_off = (index < 0) ? OC_SHED_NONE : oc_shed_hs_off[index];
  index  = oc_shed_first_after(oc_shed_ls_on, hs_off);
  ls_on  = (index < 0 || hs_off == OC_SHED_NONE) ? OC_SHED_NONE : oc_shed_ls_on[index];
  $display("RESULT %s: HS off at count %0d (fine %0d), LS on %0d ticks later, DT_HL %0d, OC_CNT %0d to %0d",
           what, (hs_off == OC_SHED_NONE) ? -1 : (hs_off / OC_SHED_TICK_CYC) - boundary,
           hs_off % OC_SHED_TICK_CYC, ls_on - hs_off, dt_hl, cuts_before[15:0], cuts_after[15:0]);
  tb_check(hs_off != OC_SHED_NONE &&
           hs_off / OC_SHED_TICK_CYC >= vld + OC_SHED_CUT_LATENCY &&
           hs_off / OC_SHED_TICK_CYC <= vld + OC_SHED_CUT_LATENCY + 1 &&
           hs_off % OC_SHED_TICK_CYC == 0,
           $sformatf("%s: HS off at count %0d fine %0d, sample valid at count %0d", what,
                     (hs_off == OC_SHED_NONE) ? -1 : (hs_off / OC_SHED_TICK_CYC) - boundary,
                     hs_off % OC_SHED_TICK_CYC, vld - boundary));
  tb_check(ls_on != OC_SHED_NONE && ls_on - hs_off == longint'(dt_hl),
           $sformatf("%s: LS on %0d ticks after HS off, DT_HL %0d", what, ls_on - hs_off, dt_hl));
  tb_check(cuts_after[15:0] == cuts_before[15:0] + 16'd1,
           $sformatf("%s: OC_CNT %0d to %0d", what, cuts_before[15:0], cuts_after[15:0]));
  tb_check(irq[BVR_IRQ_OC_CUT], $sformatf("%s: IRQ_STATUS 0x%02h without OC_CUT", what, irq));

  // A shed phase stays off after its last pulse
  if (shed) begin
    tb_check(oc_shed_hs_on[oc_shed_hs_on.size()-1] == hs_on,
             $sformatf("%s: HS pulse after the shed", what));
    tb_check(!bvr_gate_hs_o[phase] && !bvr_gate_ls_o[phase],
             $sformatf("%s: gates HS %0d LS %0d after the shed", what, bvr_gate_hs_o[phase],
                       bvr_gate_ls_o[phase]));
  end
  oc_shed_check_running(what);
endtask

task automatic oc_shed_run(int rail, int phase, int full, string name);
  oc_shed_start(rail, name);
  oc_shed_case(rail, phase, full, 1'b0, name);
  wait_periods(OC_SHED_AFTER);
  oc_shed_case(rail, phase, full, 1'b1, name);
endtask

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
// Phase 5 starts at count 266, and at 8192 ticks its pulse ends near count
// 209 of the next period, with its mid-pulse request near count 81.
task automatic test_oc_cut_shed();
  oc_shed_run(0, 5, 6, "oc_cut_shed");
endtask

// Rail A phase 3 starts at count 240, and its pulse ends near count 182 of
// the next period, with its mid-pulse request near count 54.
task automatic test_oc_cut_shed_a();
  oc_shed_run(0, 3, 4, "oc_cut_shed_a");
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
if (RAILS == 1) begin : g_oc_shed_6p_tests
  `BVR_TEST(oc_cut_shed)
end

if (RAILS == 2) begin : g_oc_shed_4p2_tests
  `BVR_TEST(oc_cut_shed_a)
end
