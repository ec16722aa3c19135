// =============================================================================
// tests_abort_hold.svh : optimizer hold after a band-change abort
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
localparam int          HOLD_MV          = 790;
localparam logic [31:0] HOLD_PE_CFG      = 32'h3004_0000;
localparam logic [31:0] HOLD_OPT_SETTLE  = 32'd4;
localparam logic [31:0] HOLD_OPT_CTRL    = 32'h4010_0401;
localparam real         HOLD_PHASE_AMPS  = 1.0;
localparam real         HOLD_LOW_CODE    = 10.0;
localparam real         HOLD_HIGH_CODE   = 50.0;
localparam longint      HOLD_PERIOD      = 64'(BVR_PERIOD_CYCLES);
localparam longint      HOLD_WINDOW      = 32;
localparam longint      HOLD_INTO_W2     = 4;
localparam longint      HOLD_START_DELAY = 5;
localparam int          HOLD_GROUPS      = 400;
localparam int          HOLD_ABORT_LIMIT = 4;

// The answers change at a count clear of every request of the rail's
// phases. With the median on, a channel passes the new code from its second sample,
// so IRAIL of the six-phase rail passes THR1 + HYST at the next boundary and
// that of rail A one boundary later.
localparam int HOLD_CHANGE_CNT[2] = '{70, 160};

// -----------------------------------------------------------------------------
// Start and abort monitor
// -----------------------------------------------------------------------------
bit     hold_on;
longint hold_boundary;
longint hold_starts[$];
bit     hold_first[$];
longint hold_aborts[$];

initial hold_on = 1'b0;

always @(posedge clk) begin
  if (u_dut.bvr_dpwm_period === 1'b1) hold_boundary = cycle_count;
  if (hold_on) begin
    if (u_dut.bvr_opt_group_start === 1'b1) begin
      hold_starts.push_back(cycle_count);
      hold_first.push_back(u_dut.bvr_opt_group_first);
    end
    if (u_dut.bvr_opt_group_abort === 1'b1) hold_aborts.push_back(cycle_count);
  end
end

// -----------------------------------------------------------------------------
// Steps
// -----------------------------------------------------------------------------
function automatic int hold_phases();
  return (RAILS == 2) ? 4 : 6;
endfunction

// Every phase-current converter answers one fixed code
task automatic hold_answer(real code);
  for (int p = 0; p < 6; p++) begin
    u_iph_adc.noise_lsb[p]  = 0.0;
    u_iph_adc.gain[p]       = 0.0;
    u_iph_adc.offset_lsb[p] = code;
  end
endtask

task automatic hold_wait_cycle(longint cycle);
  while (cycle_count < cycle) @(negedge clk);
endtask

function automatic bit hold_b_live();
  for (int p = 0; p < hold_phases(); p++)
    if (u_dut.bvr_opt_dt_lh[p*8+:8] != 8'(BVR_DT_MAX) ||
        u_dut.bvr_opt_dt_hl[p*8+:8] != 8'(BVR_DT_MAX))
      return 1'b1;
  return 1'b0;
endfunction

// A group of order 0 with B applied at the start of W2, which shows that W1
// closed clean, and the window still clean some periods into W2
task automatic hold_wait_w2(string name, output longint w2_cycle);
  logic [31:0] status;
  longint      limit;
  int          aborts;

  limit = cycle_count + longint'(HOLD_GROUPS) * HOLD_PERIOD;
  forever begin
    @(negedge clk);
    if (cycle_count > limit)
      tb_fail($sformatf("%s: no group reached W2 clean within %0d periods", name, HOLD_GROUPS));
    if (u_dut.bvr_pe_apply_b !== 1'b1 || u_dut.bvr_pe_order !== 1'b0) continue;
    w2_cycle = cycle_count;
    aborts   = hold_aborts.size();
    wait_cycles(2);
    if (!hold_b_live()) continue;
    hold_wait_cycle(w2_cycle + HOLD_INTO_W2 * HOLD_PERIOD + 20);
    apb_read(BVR_REG_PE_STATUS, status);
    if (status[BVR_PE_BUSY] && !status[BVR_PE_WIN_FLAG] && hold_aborts.size() == aborts) return;
  end
endtask

task automatic run_abort_hold(string name);
  logic [31:0] data;
  logic [31:0] status_mid;
  logic [31:0] status_late;
  logic [31:0] status_after;
  longint      w2_cycle;
  longint      change_cycle;
  longint      abort_cycle;
  longint      boundary;
  longint      close_cycle;
  longint      expected;
  longint      start;
  int          starts;
  int          band;
  int          band_level;
  int          change_cnt;

  change_cnt = HOLD_CHANGE_CNT[RAILS-1];

  // Reset configuration, short windows, rail in band 0
  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_PE_CFG, HOLD_PE_CFG);
  apb_write(BVR_REG_OPT_SETTLE, HOLD_OPT_SETTLE);
  hold_answer(HOLD_LOW_CODE);
  apb_read(rail_reg(0, BVR_RREG_BAND_THR01), data);
  band_level = int'(data[BVR_BAND_THR1_LSB+:13]);
  apb_read(rail_reg(0, BVR_RREG_BAND_THR2H), data);
  band_level += int'(data[BVR_BAND_HYST_LSB+:13]);
  set_load(0, HOLD_PHASE_AMPS * real'(hold_phases()));
  start_rail(0, HOLD_MV);
  wait_periods(4);
  apb_read(rail_reg(0, BVR_RREG_DUTY), data);
  tb_check(data[BVR_DUTY_BAND_LSB+:2] == 2'd0,
           $sformatf("%s: band %0d before the change, expected 0", name,
                     data[BVR_DUTY_BAND_LSB+:2]));
  apb_read(rail_reg(0, BVR_RREG_IRAIL), data);
  tb_check(int'(data[12:0]) == hold_phases() * int'(HOLD_LOW_CODE),
           $sformatf("%s: IRAIL %0d before the change, expected %0d", name, data[12:0],
                     hold_phases() * int'(HOLD_LOW_CODE)));

  // Group in W2, no window flagged
  hold_starts.delete();
  hold_first.delete();
  hold_aborts.delete();
  hold_on = 1'b1;
  apb_write(BVR_REG_OPT_CTRL, HOLD_OPT_CTRL);
  hold_wait_w2(name, w2_cycle);

  // Every converter answers 5 A from mid-period
  @(negedge clk);
  while (int'(u_dut.bvr_dpwm_cnt) != change_cnt) @(negedge clk);
  change_cycle = cycle_count;
  starts       = hold_starts.size();
  hold_answer(HOLD_HIGH_CODE);

  // Abort at the band change
  while (hold_aborts.size() == 0 ||
         hold_aborts[hold_aborts.size()-1] < change_cycle) begin
    @(negedge clk);
    if (cycle_count > change_cycle + longint'(HOLD_ABORT_LIMIT) * HOLD_PERIOD)
      tb_fail($sformatf("%s: no group abort within %0d periods of the change", name,
                        HOLD_ABORT_LIMIT));
  end
  abort_cycle = hold_aborts[hold_aborts.size()-1];
  boundary    = hold_boundary;
  if (boundary > abort_cycle) boundary -= HOLD_PERIOD;
  tb_check(hold_starts.size() == starts,
           $sformatf("%s: group start between the change and the abort", name));
  apb_read(rail_reg(0, BVR_RREG_DUTY), data);
  band = int'(data[BVR_DUTY_BAND_LSB+:2]);
  apb_read(rail_reg(0, BVR_RREG_IRAIL), data);
  $display("[%0d] %s: change at count %0d, band boundary %0d cycles later, abort %0d cycles after it, IRAIL %0d",
           cycle_count, name, change_cnt, boundary - change_cycle, abort_cycle - boundary,
           data[12:0]);
  tb_check(band == 1, $sformatf("%s: band %0d after the change, expected 1", name, band));
  tb_check(int'(data[12:0]) > band_level,
           $sformatf("%s: IRAIL %0d after the change, not above THR1 + HYST", name, data[12:0]));

  // The aborted window stays current with its flag up to the next boundary,
  // and the monitor window that starts there must close clean first. Its
  // report comes 3 cycles after the closing boundary, so the first start
  // follows the boundary after that.
  hold_wait_cycle(boundary + HOLD_PERIOD / 2);
  apb_read(BVR_REG_PE_STATUS, status_mid);
  close_cycle = boundary + (HOLD_WINDOW + 1) * HOLD_PERIOD;
  expected    = close_cycle + HOLD_PERIOD + HOLD_START_DELAY;
  hold_wait_cycle(close_cycle - 40);
  apb_read(BVR_REG_PE_STATUS, status_late);
  while (cycle_count <= expected && hold_starts.size() == starts) @(negedge clk);
  hold_on = 1'b0;

  // First start after the change
  if (hold_starts.size() == starts) begin
    tb_check(1'b0, $sformatf("%s: no group start up to %0d cycles after the band change at cycle %0d",
                             name, expected - boundary, boundary));
  end else begin
    start = hold_starts[starts];
    $display("RESULT %s: first start %0d cycles after the band-change boundary, expected %0d",
             name, start - boundary, expected - boundary);
    tb_check(start >= expected,
             $sformatf("%s: group start %0d cycles after the band change, before a window that began after it closed clean (%0d)",
                       name, start - boundary, expected - boundary));
    tb_check(start <= expected,
             $sformatf("%s: group start %0d cycles after the band change, later than %0d",
                       name, start - boundary, expected - boundary));
    tb_check(hold_first[starts], $sformatf("%s: start after the drop not marked first", name));
    hold_wait_cycle(start + 3);
    apb_read(BVR_REG_PE_STATUS, status_after);
    tb_check(status_after[BVR_PE_BUSY], $sformatf("%s: start not accepted, PE_STATUS 0x%08h",
                                                  name, status_after));
  end

  // Window flags read on the way
  $display("RESULT %s: PE_STATUS 0x%08h half a period after the band change, 0x%08h before the window closes",
           name, status_mid, status_late);
  tb_check(status_mid[BVR_PE_WIN_FLAG] && !status_mid[BVR_PE_BUSY],
           $sformatf("%s: PE_STATUS 0x%08h in the period of the band change, expected the aborted window flagged and not busy",
                     name, status_mid));
  tb_check(!status_late[BVR_PE_WIN_FLAG] && !status_late[BVR_PE_BUSY],
           $sformatf("%s: PE_STATUS 0x%08h late in the first window after the change, expected clean and not busy",
                     name, status_late));
  check_no_fault(0, name);
endtask

task automatic test_abort_hold();
  run_abort_hold("abort_hold");
endtask

task automatic test_abort_hold_a();
  run_abort_hold("abort_hold_a");
endtask

// -----------------------------------------------------------------------------
// Dispatcher
// -----------------------------------------------------------------------------
if (RAILS == 1) begin : g_abort_hold_6p_tests
  `BVR_TEST(abort_hold)
end

if (RAILS == 2) begin : g_abort_hold_4p2_tests
  `BVR_TEST(abort_hold_a)
end
