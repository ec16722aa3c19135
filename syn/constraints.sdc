# =============================================================================
# constraints.sdc : 320 MHz clock and port delays of builds and units
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 3125

create_clock -name clk -period $clk_period [get_ports clk]

# A unit of bvr_top is laid out alone (bvr_comp and the like), and the
# builds bvr_vrc_6p and bvr_vrc_4p2 are timed whole.
set design [current_design]

# -----------------------------------------------------------------------------
# Pins of the block
# -----------------------------------------------------------------------------
# Every output pin of the block is timed with a 5 fF load.
set pin_load  5

# Phase of a gate or fine-code port, -1 for any other port. Phase p owns gate
# bit p and fine-code bits 5p to 5p + 4, on the builds (bvr_gate_hs_o) and on
# bvr_dpwm alone (bvr_dpwm_gate_hs_o).
proc bvr_phase_of {port_name} {
  if {[regexp {^bvr_(?:dpwm_)?(gate|fine)_[hl]s_o\[([0-9]+)\]$} $port_name -> kind bit]} {
    return [expr {$kind eq "gate" ? $bit : $bit / 5}]
  }
  return -1
}

if {[string match bvr_vrc_* $design]} {
  # ---------------------------------------------------------------------------
  # Port delays (ps)
  # ---------------------------------------------------------------------------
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

  set plain_outputs {}
  foreach port [all_outputs] {
    if {[bvr_phase_of [get_full_name $port]] < 0} {
      lappend plain_outputs $port
    }
  }

  set_input_delay  -clock clk -max $input_max  $sync_inputs
  set_input_delay  -clock clk -min $input_min  $sync_inputs
  set_output_delay -clock clk -max $output_max $plain_outputs
  set_output_delay -clock clk -min $output_min $plain_outputs
  set_load $pin_load $plain_outputs

  # ---------------------------------------------------------------------------
  # Asynchronous inputs
  # ---------------------------------------------------------------------------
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
} else {
  # ---------------------------------------------------------------------------
  # Unit port budget (ps)
  # ---------------------------------------------------------------------------
  # bvr_top holds no logic between its units, so a path between two units runs
  # from a flop of the sending unit to its output port, over a wire at the top
  # level, and from the receiving unit's input port to a flop. Each signal
  # between units gets a launch time, by which the sending unit must present
  # it at its port, measured from the clock edge at the unit's clock pin. The
  # receiving unit sees it at the launch time plus the wire, and keeps the
  # rest of the cycle. A signal not listed below is launched by 1025 ps,
  # which every such unit output meets at synthesis with 560 ps to spare,
  # and leaves a receiving unit 2025 ps against a deepest input path of
  # 1480 ps (bvr_comp of the 4+2 build).
  set top_wire        75
  set launch_default  1025

  # The figures below are from the unit syntheses at WC.
  set launch_table {
    bvr_sync_*               400
    sync                     400
    rst_sync_n               300
    bvr_regs_pe_win          400
    bvr_regs_pe_settle       400
    bvr_regs_pe_var_init     400
    bvr_seq_run              600
    bvr_seq_all_off          600
    bvr_seq_crowbar          600
    bvr_dpwm_period          600
    bvr_opt_group_abort      600
    bvr_seq_phase_on         700
    bvr_regs_dt_wr          1200
    bvr_regs_floor_wr       1200
    bvr_pe_apply_a          1300
    bvr_pe_apply_b          1300
    bvr_dpwm_latch          1400
    bvr_pe_win_start        1500
    bvr_regs_cnt_clr        1900
    bvr_regs_fault_clr      1900
  }

  # Early launches. The synchronizer flops (bvr_sync_* at their receivers,
  # sync_o and rst_sync_n in the synchronizer layouts) and the register
  # block's window and variance settings are plain flop outputs (under 100 ps
  # at synthesis). The synchronized reset is launched by 300 ps, so that 100
  # ps of the receivers' 400 ps is left for the top level's buffer tree. The
  # sequencer's run, all-off, crowbar and phase enables and the optimizer's
  # group abort leave flops through their fanout buffers (340 ps, phase
  # enables 500 ps), and the DPWM period strobe leaves a flop of its own. They
  # are launched early because each one passes combinationally through
  # another unit.
  #
  # Late launches, for outputs with a combinational path from an input:
  #   bvr_regs_dt_wr, bvr_regs_floor_wr  the period strobe, 245 ps in bvr_regs
  #   bvr_pe_apply_a, bvr_pe_apply_b     the window length, 515 ps in bvr_pwrest
  #   bvr_dpwm_latch                     the phase enables, 335 ps in bvr_dpwm
  #   bvr_pe_win_start                   the window length, 740 ps in bvr_pwrest
  #   bvr_regs_cnt_clr, fault_clr        APB pins at 1250 ps, 120 ps in bvr_regs
  # Their receivers need at most 1465 ps behind the apply strobes (bvr_dtopt)
  # and 805 ps behind the counter clear (bvr_protect).

  # Hold is budgeted at 80 ps from the clock edge, less than the clock tree
  # of a laid-out unit at BC alone (83 ps to the flops of bvr_frontend). Each
  # sending unit is held to it at its outputs, and each receiving unit may
  # count on it.
  set hold_launch     80

  # Ports on the pins of the chip keep the whole build's delays.
  set pin_in_max    1250
  set pin_in_min      50
  set pin_out_max   1250
  set pin_out_min      0

  # The synchronized reset leaves the bvr_reset_sync flop and crosses the top
  # level's own buffer tree before it reaches a unit, so 400 ps is allowed
  # there. Its release is timed as recovery and removal inside the unit.
  set reset_in_max   400

  set pin_ports {
    bvr_err_vld_i*     bvr_err_data_i*
    bvr_iph_vld_i*     bvr_iph_data_i*
    bvr_vin_vld_i      bvr_vin_data_i*
    bvr_iin_vld_i      bvr_iin_data_i*
    bvr_psel_i         bvr_penable_i      bvr_pwrite_i
    bvr_paddr_i*       bvr_pwdata_i*      bvr_pstrb_i*       bvr_pprot_i*
    bvr_prdata_o*      bvr_pready_o       bvr_pslverr_o      bvr_irq_o
  }

  # Unit outputs that bvr_top passes straight to pins of the chip keep their
  # launch budget and carry the pin load. The DPWM's converter request drives
  # the input-voltage and input-current pins both.
  set pin_driven {
    bvr_dpwm_err_req_o*  1
    bvr_dpwm_iph_req_o*  1
    bvr_dpwm_vi_req_o    2
    bvr_seq_vset_o*      1
  }

  proc bvr_launch {port_name} {
    upvar launch_table launch_table launch_default launch_default
    regsub {_[io](\[[0-9]+\])?$} $port_name {} signal
    foreach {pattern launch} $launch_table {
      if {[string match $pattern $signal]} {
        return $launch
      }
    }
    return $launch_default
  }

  proc bvr_pins_driven {port_name} {
    upvar pin_driven pin_driven
    foreach {pattern pins} $pin_driven {
      if {[string match $pattern $port_name]} {
        return $pins
      }
    }
    return 0
  }

  proc bvr_on_pin {port_name} {
    upvar pin_ports pin_ports
    foreach pattern $pin_ports {
      if {[string match $pattern $port_name]} {
        return 1
      }
    }
    return 0
  }

  foreach port [all_inputs] {
    set name [get_full_name $port]
    if {$name eq "clk"} {
      continue
    } elseif {$name eq "rst_n"} {
      set_input_delay  -clock clk -max $reset_in_max $port
      set_input_delay  -clock clk -min $hold_launch  $port
    } elseif {[bvr_on_pin $name]} {
      set_input_delay  -clock clk -max $pin_in_max   $port
      set_input_delay  -clock clk -min $pin_in_min   $port
    } else {
      set_input_delay  -clock clk -max [expr {[bvr_launch $name] + $top_wire}] $port
      set_input_delay  -clock clk -min $hold_launch  $port
    }
  }

  foreach port [all_outputs] {
    set name [get_full_name $port]
    if {[bvr_phase_of $name] >= 0} {
      continue
    } elseif {[bvr_on_pin $name]} {
      set_output_delay -clock clk -max $pin_out_max  $port
      set_output_delay -clock clk -min $pin_out_min  $port
      set_load $pin_load $port
    } else {
      set_output_delay -clock clk -max [expr {$clk_period - [bvr_launch $name]}] $port
      set_output_delay -clock clk -min [expr {-$hold_launch}] $port
      set pins [bvr_pins_driven $name]
      if {$pins > 0} {
        set_load [expr {$pins * $pin_load}] $port
      }
    }
  }
}

# -----------------------------------------------------------------------------
# Gate and fine-code pins
# -----------------------------------------------------------------------------
# The delay line times each edge from a gate pin and the fine code that
# changes with it, so the pins of one phase must switch within one tick
# (97.66 ps) of each other at every corner. One SDC serves WC and BC, and in
# the bvr_dpwm layout these pins switch 300 to 400 ps after the clock edge at
# WC but 150 to 200 ps after it at BC, clock tree included. No window of
# arrival narrower than a tick holds at both corners, so the window is wide
# (100 to 800 ps, which leaves room for the deeper clock tree of the whole
# block) and the spread is held by data checks, which each corner times on
# its own.
#
# Each pin of a phase gets a setup data check against every other pin of the
# phase, which bounds the latest late arrival by the earliest early one. No
# hold data check is used, because OpenSTA times it against the previous
# clock edge. The checks allow 85 ps, 12 ps under a tick, because they take
# the clock reconvergence credit (about 10 ps at WC) that the spread report
# of the layout leaves in.
set phase_late     800
set phase_early    100
set phase_spread    85

set phase_pins [dict create]
foreach port [all_outputs] {
  set phase [bvr_phase_of [get_full_name $port]]
  if {$phase >= 0} {
    dict lappend phase_pins $phase $port
  }
}

dict for {phase pins} $phase_pins {
  set_output_delay -clock clk -max [expr {$clk_period - $phase_late}] $pins
  set_output_delay -clock clk -min [expr {-$phase_early}] $pins
  set_load $pin_load $pins
  foreach early $pins {
    foreach late $pins {
      if {$late ne $early} {
        set_data_check -from $early -to $late -setup [expr {-$phase_spread}]
      }
    }
  }
}
