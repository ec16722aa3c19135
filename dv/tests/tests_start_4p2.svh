// =============================================================================
// tests_start_4p2.svh : 4+2 starts into a charged, loaded output
// =============================================================================

// -----------------------------------------------------------------------------
// Loads
// -----------------------------------------------------------------------------
// 10 A per phase on the started rail, as the six-phase start at 60 A. The
// other rail regulates at its usual load throughout.
localparam real START2_AMPS_PER_PHASE = 10.0;
localparam real START2_OTHER_AMPS[2]  = '{15.0, 8.0};
localparam int  START2_MV             = 800;

// -----------------------------------------------------------------------------
// Start of one rail into a charged output and a heavy load
// -----------------------------------------------------------------------------
task automatic run_start2_heavy_charged(int rail);
  logic [31:0] cuts_before;
  logic [31:0] cuts_after;
  logic [31:0] data;
  int          other;
  int          cuts;
  real         amps;
  real         other_volts;
  string       what;

  other = 1 - rail;
  amps  = START2_AMPS_PER_PHASE * real'(two_full_count(rail));
  what  = $sformatf("rail %0d start at %0d mV from 0.8 V into %.0f A", rail, START2_MV, amps);
  other_volts = 1.0e-3 * real'(START2_MV);

  reset_dut(8);
  wait_cycles(8);
  apb_write(BVR_REG_IRQ_ENABLE, 32'h1F);
  u_load.collapse_v[rail] = HEAVY_COLLAPSE_V;
  set_load(rail, RESTART_LOAD_A);
  set_load(other, START2_OTHER_AMPS[other]);
  two_enable(other, START2_MV);
  two_wait_regulate(2'b01 << other, START2_MV);
  wait_periods(LOOP_SETTLE);

  // Charge the stopped rail and let its code settle on the output
  u_plant.precharge(rail, 0.8);
  wait_periods(4);
  apb_read(BVR_REG_OC_CNT, cuts_before);
  vout_window_clear();

  start_watch_begin(rail);
  set_load(rail, amps);
  two_enable(rail, START2_MV);
  two_wait_regulate(2'b01 << rail, START2_MV);
  $display("[%0d] %s: REGULATE with vout %.4f V, preset duty %0d ticks", cycle_count, what,
           u_plant.vout[rail], u_dut.bvr_seq_preset_duty[rail*14+:14]);
  wait_periods(RESTART_HOLD);
  start_watch_end(START2_MV, 1'b1, what);

  apb_read(BVR_REG_OC_CNT, cuts_after);
  cuts = int'(cuts_after[15:0]) - int'(cuts_before[15:0]);
  $display("RESULT %s: %0d overcurrent cuts, rail %0d at %.4f to %.4f V", what, cuts, other,
           vout_low[other], vout_high[other]);
  tb_check(cuts == 0, $sformatf("%s: %0d overcurrent cuts", what, cuts));
  tb_check(vout_low[other] > other_volts - LOOP_BAND_V && vout_high[other] < other_volts + LOOP_BAND_V,
           $sformatf("%s: rail %0d output %.4f to %.4f V", what, other, vout_low[other],
                     vout_high[other]));
  for (int r = 0; r < 2; r++) begin
    apb_read(two_fault_reg(r), data);
    tb_check(data == 32'd0, $sformatf("%s: FAULT%0d reads 0x%02h", what, r, data));
    tb_check(rail_state(r) == BVR_RAIL_REGULATE,
             $sformatf("%s: rail %0d state %0d", what, r, rail_state(r)));
  end
endtask

task automatic test_start_heavy_charged_a();
  run_start2_heavy_charged(0);
endtask

task automatic test_start_heavy_charged_b();
  run_start2_heavy_charged(1);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
`define BVR_START_4P2_TESTS \
  `BVR_TEST(start_heavy_charged_a) \
  `BVR_TEST(start_heavy_charged_b)
