# =============================================================================
# elab.tcl : Yosys elaboration check of one build
# =============================================================================

yosys -import

set build   $::env(BVR_BUILD)
set top     $::env(BVR_TOP)
set flist   $::env(BVR_FLIST)
set scratch $::env(BVR_SCRATCH)
set verdict $::env(BVR_VERDICT)

set latch_cells {t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_SR_*}

# Runs a Yosys command and returns its output, which still goes to the log.
proc capture {args} {
  global scratch
  yosys tee -o $scratch {*}$args
  set handle [open $scratch]
  set text [read $handle]
  close $handle
  return $text
}

proc first_number {pattern text} {
  if {[regexp -- $pattern $text -> value]} {
    return $value
  }
  return 0
}

# -----------------------------------------------------------------------------
# Read and elaborate
# -----------------------------------------------------------------------------
read_slang -f $flist --top $top
hierarchy -check -top $top
yosys proc
flatten

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
set latches [first_number {(\d+) objects} [capture select -count {*}$latch_cells]]
set inits   [first_number {(\d+) objects} [capture select -count a:init]]
set loops   [first_number {Found (\d+) SCCs\.} [capture scc]]

set report   [capture check]
set problems [first_number {Found and reported (\d+) problems} $report]
set multiple [regexp -all -line {multiple conflicting drivers} $report]

set wires {}
foreach {match wire} [regexp -all -inline -line \
    {Wire (\S+?)(?: \[\d+\])? is used but has no driver} $report] {
  lappend wires $wire
}
set undriven [llength [lsort -unique $wires]]

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
if {$latches + $inits + $loops + $problems == 0} {
  set line "elab $build: PASS"
} else {
  set line [format "elab %s: FAIL latches %d, loops %d, undriven wires %d,\
      multiply driven bits %d, initial values %d, check problems %d" \
      $build $latches $loops $undriven $multiple $inits $problems]
}
set handle [open $verdict w]
puts $handle $line
close $handle

# Fail the run through Yosys itself so the log is closed cleanly.
select -assert-none {*}$latch_cells
select -assert-none a:init
scc -expect 0
check -assert
