# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

set build   $::env(BVR_BUILD)
set top     $::env(BVR_TOP)
set netlist $::env(BVR_NETLIST)
set sdc     $::env(BVR_SDC)
set libs    $::env(BVR_LIBS)
set report  $::env(BVR_REPORT)
set verdict $::env(BVR_VERDICT)

set path_count 10

# -----------------------------------------------------------------------------
# Load
# -----------------------------------------------------------------------------
foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# Recovery and removal on the synchronized reset are left out before
# placement, because that net is not buffered until then and its slew means
# nothing yet. Data pins are timed in full.
set sta_recovery_removal_checks_enabled 0

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
set cells [llength [get_cells *]]
set flops [llength [all_registers -edge_triggered -cells]]
set wns   [worst_slack -max]
set tns   [total_negative_slack -max]
set whs   [worst_slack -min]

# Ports without delays, flops without a clock, loops and untimed endpoints
set checked [check_setup -verbose -no_input_delay -no_output_delay \
    -unconstrained_endpoints -no_clock -loops]

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------
# Register-to-register paths are listed apart from the port paths, because
# the port figures rest on the assumed external delays.
proc path_row {path_end} {
  set pins  [[$path_end path] pins]
  set first [lindex $pins end]

  # Step past the ideal clock port to the launching flop
  if {[$first is_top_level_port] && [get_full_name $first] eq "clk"} {
    set first [lindex $pins end-1]
  }
  set final [$path_end pin]
  set depth 0
  set last  ""
  foreach pin $pins {
    if {[$pin is_top_level_port]} {
      continue
    }
    set instance [$pin instance]
    if {$instance ne $last} {
      incr depth
      set last $instance
    }
  }

  # Logic depth counts the cells between the start and end flops
  foreach pin [list $first $final] {
    if {![$pin is_top_level_port]} {
      incr depth -1
    }
  }
  return [format "%-9.1f %-6d  %-64s  %s" [expr {[$path_end slack] * 1e12}] \
      $depth [get_full_name $first] [get_full_name $final]]
}

proc worst_rows {args} {
  global path_count
  set rows {}
  foreach path_end [find_timing_paths -path_delay max -sort_by_slack \
      -group_path_count $path_count -endpoint_path_count 1 {*}$args] {
    lappend rows [path_row $path_end]
  }
  return $rows
}

set flop_clocks   [all_registers -edge_triggered -clock_pins]
set flop_data     [all_registers -edge_triggered -data_pins]
set register_rows [worst_rows -from $flop_clocks -to $flop_data]
set input_rows    [worst_rows -from [all_inputs]]
set output_rows   [worst_rows -to [all_outputs]]

set header [format "%-9s %-6s  %-64s  %s" "slack_ps" "depth" "startpoint" "endpoint"]
set handle [open $report w]
puts $handle [format "build %s at WC, ideal clock, no wire parasitics" $build]
puts $handle [format "cells %d, flops %d, WNS %.1f ps, TNS %.1f ps, worst hold %.1f ps" \
    $cells $flops $wns $tns $whs]
foreach {title rows} [list "register to register" $register_rows \
    "from inputs" $input_rows "to outputs" $output_rows] {
  puts $handle ""
  puts $handle "Worst paths, $title"
  puts $handle $header
  foreach row $rows {
    puts $handle $row
  }
}
close $handle

report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout} -digits 1 > $report.paths

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
if {!$checked} {
  set state "FAIL, constraints incomplete"
} elseif {$wns < 0} {
  set state "FAIL, negative slack"
} else {
  set state "PASS"
}
set line [format "synth %s: cells %d, flops %d, WNS %.1f ps, TNS %.1f ps: %s" \
    $build $cells $flops $wns $tns $state]
set handle [open $verdict w]
puts $handle $line
close $handle
puts $line
