// =============================================================================
// tests_gls.svh : regulation test of a synthesized netlist
// =============================================================================

// Only ports, registers and the plant are read here, because a netlist has
// none of the RTL's internal nets.
localparam real GLS_BAND_V  = 10.0e-3;
localparam int  GLS_SETTLE  = 200;
localparam int  GLS_WINDOW  = 100;

// -----------------------------------------------------------------------------
// Soft start and regulation of every rail
// -----------------------------------------------------------------------------
task automatic test_gls_regulate();
  int          mv  [2] = '{800, 1000};
  real         amps[2] = '{20.0, 10.0};
  logic [31:0] data;

  reset_dut(8);
  for (int r = 0; r < RAILS; r++) set_load(r, amps[r]);
  for (int r = 0; r < RAILS; r++) begin
    start_rail(r, mv[r]);
    $display("[%0d] rail %0d in REGULATE at %.4f V", cycle_count, r, u_plant.vout[r]);
  end

  wait_periods(GLS_SETTLE);
  vout_window_clear();
  wait_periods(GLS_WINDOW);

  read_rail_states();
  for (int r = 0; r < RAILS; r++) begin
    $display("[%0d] rail %0d: vout %.4f to %.4f V, target %.3f V", cycle_count, r, vout_low[r],
             vout_high[r], 1.0e-3 * mv[r]);
    tb_check(vout_low[r] > 1.0e-3 * mv[r] - GLS_BAND_V &&
             vout_high[r] < 1.0e-3 * mv[r] + GLS_BAND_V,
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
