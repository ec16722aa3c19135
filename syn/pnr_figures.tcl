# =============================================================================
# pnr_figures.tcl : per-corner timing and size of a finished layout
# =============================================================================

# Runs at the end of the flow's final report, with the routed design and its
# extracted parasitics loaded. The flow's own report gives the worst slack
# over both corners together, so each corner is written here on its own.
set figures $::env(REPORTS_DIR)/6_figures.rpt
set handle  [open $figures w]

# -----------------------------------------------------------------------------
# Timing per corner (ps)
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $handle [format "corner %-2s setup_wns %10.2f setup_tns %12.2f hold_wns %10.2f hold_tns %12.2f" \
      $corner \
      [worst_slack -max -corner $corner] \
      [total_negative_slack -max -corner $corner] \
      [worst_slack -min -corner $corner] \
      [total_negative_slack -min -corner $corner]]
}

# Ports without delays and endpoints without a check
set complete [check_setup -no_input_delay -no_output_delay \
    -unconstrained_endpoints -no_clock -loops]
puts $handle [format "constraints %s" [expr {$complete ? "complete" : "incomplete"}]]

# -----------------------------------------------------------------------------
# Cells, flops and area
# -----------------------------------------------------------------------------
# Fillers, tap cells and other physical-only cells are left out of the count.
set block      [ord::get_db_block]
set dbu        [[ord::get_db_tech] getDbUnitsPerMicron]
set cells      0
set area       0.0
set physical   0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master getType] ne "CORE" || [$master isFiller]} {
    incr physical
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set flops [llength [all_registers -edge_triggered -cells]]
puts $handle [format "cells %d flops %d area_um2 %.2f physical %d" $cells $flops $area $physical]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is counted as unrouted.
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle [format "nets %d unrouted %d" $nets $unrouted]

# -----------------------------------------------------------------------------
# Pin spread per phase and corner (ps)
# -----------------------------------------------------------------------------
# Written only where the gate and fine-code pins are, so in bvr_dpwm. A phase
# whose pins lack a timed arrival is written as none.
source [file join [file dirname [info script]] pin_spread.tcl]
set groups [bvr_phase_ports]
foreach corner $::env(CORNERS) {
  foreach phase [lsort -integer [dict keys $groups]] {
    set spread [bvr_pin_spread [dict get $groups $phase] -corner $corner]
    if {$spread eq ""} {
      puts $handle [format "spread %-2s phase %d none" $corner $phase]
    } else {
      puts $handle [format "spread %-2s phase %d ps %7.2f early %s late %s" \
          $corner $phase {*}$spread]
    }
  }
}
close $handle
