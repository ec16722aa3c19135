# =============================================================================
# pin_groups.tcl : one ordered pin group per gate phase
# =============================================================================

# The pins of one phase are placed side by side, so that their wires from the
# output flops are of nearly equal length and the phase keeps its pin spread
# under one tick. Designs without gate pins get no group.
source [file join [file dirname [info script]] pin_spread.tcl]

set groups [bvr_phase_ports]
foreach phase [lsort -integer [dict keys $groups]] {
  set names {}
  foreach port [dict get $groups $phase] {
    lappend names [get_full_name $port]
  }
  set_io_pin_constraint -group -order -pin_names $names
}
