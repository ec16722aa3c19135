// =============================================================================
// tests_gls.svh : regulation test of a synthesized netlist
// =============================================================================

// Only ports, registers and the plant are read here, because a netlist has
// none of the RTL's internal nets.
localparam real GLS_BAND_V  = 10.0e-3;
localparam int  GLS_MV      = 800;
localparam int  GLS_SETTLE  = 100;
localparam int  GLS_WINDOW  = 100;

// -----------------------------------------------------------------------------
// Soft start and regulation of every rail
// -----------------------------------------------------------------------------
task automatic test_gls_regulate();
  real         amps[2] = '{20.0, 10.0};
  logic [31:0] data;
  logic [31:0] ctrl;
  bit          all_regulate;
  longint      limit;

  reset_dut(8);
  for (int r = 0; r < RAILS; r++) set_load(r, amps[r]);

  // Both rails of the 4+2 build start together, to halve the run.
  apb_read(BVR_REG_CTRL, ctrl);
  for (int r = 0; r < RAILS; r++) begin
    apb_read(rail_reg(r, BVR_RREG_VSET), data);
    data[9:0] = 10'(GLS_MV);
    apb_write(rail_reg(r, BVR_RREG_VSET), data);
    ctrl[r] = 1'b1;
  end
  apb_write(BVR_REG_CTRL, ctrl);
  rail_en_pin = '1;

  limit = cycle_count + longint'(GLS_MV + 300) * longint'(BVR_PERIOD_CYCLES);
  do begin
    wait_cycles(BVR_PERIOD_CYCLES);
    read_rail_states();
    all_regulate = 1'b1;
    for (int r = 0; r < RAILS; r++) begin
      if (rail_state(r) == BVR_RAIL_FAULT) tb_fail($sformatf("rail %0d fault in soft start", r));
      if (rail_state(r) != BVR_RAIL_REGULATE) all_regulate = 1'b0;
    end
    if (cycle_count > limit) tb_fail("rails never reached REGULATE");
  end while (!all_regulate);
  $display("[%0d] every rail in REGULATE", cycle_count);

  wait_periods(GLS_SETTLE);
  vout_window_clear();
  wait_periods(GLS_WINDOW);

  read_rail_states();
  for (int r = 0; r < RAILS; r++) begin
    $display("[%0d] rail %0d: vout %.4f to %.4f V, target %.3f V", cycle_count, r, vout_low[r],
             vout_high[r], 1.0e-3 * GLS_MV);
    tb_check(vout_low[r] > 1.0e-3 * GLS_MV - GLS_BAND_V &&
             vout_high[r] < 1.0e-3 * GLS_MV + GLS_BAND_V,
             $sformatf("rail %0d output %.4f to %.4f V outside +-%.0f mV", r, vout_low[r],
                       vout_high[r], GLS_BAND_V * 1.0e3));
    apb_read((r != 0) ? BVR_REG_FAULT1 : BVR_REG_FAULT0, data);
    tb_check(data == 32'd0, $sformatf("FAULT%0d reads 0x%02h", r, data));
    tb_check(rail_state(r) == BVR_RAIL_REGULATE,
             $sformatf("rail %0d state %0d", r, rail_state(r)));
  end
endtask

`define BVR_GLS_TESTS \
  `BVR_TEST(gls_regulate)
