# =============================================================================
# constraints.sdc : 320 MHz clock and port delays
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 3125

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port delays (ps)
# -----------------------------------------------------------------------------
set input_max   1250
set input_min     50
set output_max  1250
set output_min     0

set sync_inputs [get_ports {
  bvr_err_vld_i*     bvr_err_data_i*
  bvr_iph_vld_i*     bvr_iph_data_i*
  bvr_vin_vld_i      bvr_vin_data_i*
  bvr_iin_vld_i      bvr_iin_data_i*
  bvr_psel_i         bvr_penable_i      bvr_pwrite_i
  bvr_paddr_i*       bvr_pwdata_i*      bvr_pstrb_i*       bvr_pprot_i*
}]
set async_inputs [get_ports {
  bvr_rail_en_i*     bvr_stage_fault_i* bvr_shoot_i*
}]
set reset_input [get_ports rst_n]

set_input_delay  -clock clk -max $input_max  $sync_inputs
set_input_delay  -clock clk -min $input_min  $sync_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# -----------------------------------------------------------------------------
# Asynchronous inputs
# -----------------------------------------------------------------------------
# Rail enable, stage fault and shoot-through land only on the first flop of
# bvr_sync, and their phase to clk is arbitrary. Setup is kept with zero input
# delay to hold the wire to the synchronizer short. Hold is not checked,
# because a late change is simply taken one cycle later.
set_input_delay  -clock clk -max 0 $async_inputs
set_input_delay  -clock clk -min 0 $async_inputs
set_false_path -hold -from $async_inputs

# rst_n reaches only the clear pins of bvr_reset_sync, which retimes its
# release to clk, so its arrival is unrelated to clk and it is not timed.
set_input_delay  -clock clk -max 0 $reset_input
set_input_delay  -clock clk -min 0 $reset_input
set_false_path -from $reset_input
