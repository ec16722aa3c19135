# =============================================================================
# pin_spread.tcl : arrival spread of each phase's gate and code pins
# =============================================================================

# Output ports by phase. Phase p owns gate bit p and fine-code bits 5p to
# 5p + 4, in the builds (bvr_gate_hs_o) and in bvr_dpwm alone
# (bvr_dpwm_gate_hs_o).
proc bvr_phase_ports {} {
  set groups [dict create]
  foreach port [all_outputs] {
    set name [get_full_name $port]
    if {[regexp {^bvr_(?:dpwm_)?(gate|fine)_[hl]s_o\[([0-9]+)\]$} $name -> kind bit]} {
      set phase [expr {$kind eq "gate" ? $bit : $bit / 5}]
      dict lappend groups $phase $port
    }
  }
  return $groups
}

# Latest late arrival less earliest early arrival over the ports, in ps, and
# the two pins that set them. Arrivals are read from output-delay path ends,
# which count from the clk edge at time 0. A port without both a timed rise
# and a timed fall returns an empty list.
proc bvr_pin_spread {ports args} {
  set late     ""
  set early    ""
  set late_at  ""
  set early_at ""
  foreach port $ports {
    foreach delay {max min} {
      set edges {}
      foreach path_end [find_timing_paths -to $port -path_delay $delay \
          -group_path_count 1000 -endpoint_path_count 1000 {*}$args] {
        if {![$path_end is_output_delay]} {
          continue
        }
        set arrival [expr {[$path_end data_arrival_time] * 1e12}]
        lappend edges [$path_end end_transition]
        if {$delay eq "max" && ($late eq "" || $arrival > $late)} {
          set late    $arrival
          set late_at [get_full_name $port]
        }
        if {$delay eq "min" && ($early eq "" || $arrival < $early)} {
          set early    $arrival
          set early_at [get_full_name $port]
        }
      }
      if {[llength [lsort -unique $edges]] != 2} {
        return {}
      }
    }
  }
  if {$late eq ""} {
    return {}
  }
  return [list [expr {$late - $early}] $early_at $late_at]
}
