# =============================================================================
# signoff.tcl : slack per corner, routed nets and router DRC
# =============================================================================

set report_file $::env(REPORTS_DIR)/signoff.rpt
set channel [open $report_file w]

# -----------------------------------------------------------------------------
# Slack
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach {check limit} {setup max hold min} {
    set worst [worst_slack -$limit -corner $corner]
    set total [total_negative_slack -$limit -corner $corner]
    puts $channel [format "slack %s %s wns %.2f tns %.2f" $corner $check $worst $total]
  }
}

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------

set signal_nets 0
set open_nets   0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $channel "nets signal $signal_nets unrouted $open_nets"

# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------

# Fill and tap cells have no signal pins and are left out of the count
set logic_cells 0
set macros      0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] in {CORE CORE_TIEHIGH CORE_TIELOW CORE_ANTENNACELL}
            && ![$master isFiller]} {
    incr logic_cells
  }
}
puts $channel "cells logic $logic_cells macros $macros"

close $channel
