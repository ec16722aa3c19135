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
# Pin spread per phase
# -----------------------------------------------------------------------------
# With an ideal clock and no wires the spread holds only the flops' clock to
# output and the cells behind them. Clock skew and routing are added by the
# layout, whose report checks the spread again at both corners.
source [file join [file dirname [info script]] pin_spread.tcl]
set tick           [expr {[get_property [get_clocks clk] period] / 32.0}]
set phase_groups   [bvr_phase_ports]
set spread_rows    {}
set spread_worst   0.0
set spread_missing [expr {[dict size $phase_groups] != 6}]
foreach phase [lsort -integer [dict keys $phase_groups]] {
  set spread [bvr_pin_spread [dict get $phase_groups $phase]]
  if {$spread eq ""} {
    lappend spread_rows [format "%-6d %-9s" $phase none]
    set spread_missing 1
    continue
  }
  lassign $spread value early_at late_at
  lappend spread_rows [format "%-6d %-9.1f %-28s %s" $phase $value $early_at $late_at]
  set spread_worst [expr {max($spread_worst, $value)}]
}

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
puts $handle ""
puts $handle [format "Pin spread per phase, limit %.2f ps" $tick]
puts $handle [format "%-6s %-9s %-28s %s" "phase" "spread_ps" "earliest" "latest"]
foreach row $spread_rows {
  puts $handle $row
}
close $handle

report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout} -digits 1 > $report.paths

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
if {!$checked} {
  set state "FAIL, constraints incomplete"
} elseif {$spread_missing} {
  set state "FAIL, no pin spread for every phase"
} elseif {$spread_worst >= $tick} {
  set state "FAIL, pin spread"
} elseif {$wns < 0} {
  set state "FAIL, negative slack"
} else {
  set state "PASS"
}
if {$spread_missing} {
  set spread_text none
} else {
  set spread_text [format "%.1f ps" $spread_worst]
}
set line [format "synth %s: cells %d, flops %d, WNS %.1f ps, TNS %.1f ps, pin spread %s: %s" \
    $build $cells $flops $wns $tns $spread_text $state]
set handle [open $verdict w]
puts $handle $line
close $handle
puts $line
