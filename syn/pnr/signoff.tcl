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
# Recovery, removal and clock crossings
# -----------------------------------------------------------------------------

source [file join [file dirname [info script]] .. timing_checks.tcl]

set corner_scenes {}
foreach corner $::env(CORNERS) {
  lappend corner_scenes $corner $corner
}
write_async_checks $channel $corner_scenes

# -----------------------------------------------------------------------------
# Port clocks
# -----------------------------------------------------------------------------

# The source latency of each virtual clock is read back from the constraints
# as they stand at the end, where write_sdc gives one line per value.
set clock_sdc $::env(REPORTS_DIR)/signoff_clocks.sdc
write_sdc -no_timestamp $clock_sdc
set clock_channel [open $clock_sdc r]
set clock_lines [split [read $clock_channel] "\n"]
close $clock_channel

foreach clock [all_clocks] {
  if {[llength [get_property $clock sources]] > 0} {
    continue
  }
  set name  [get_property $clock full_name]
  set early {}
  set late  {}
  foreach line $clock_lines {
    if {![string match "set_clock_latency *-source*" $line]
        || ![string match "*\{$name\}*" $line]} {
      continue
    }
    if {![regexp {\s(-?[0-9.]+)\s} $line -> value]} {
      continue
    }
    if {![string match "* -late *" $line]} {
      lappend early $value
    }
    if {![string match "* -early *" $line]} {
      lappend late $value
    }
  }
  if {[llength $early] == 0 || [llength $late] == 0} {
    puts $channel "latency $name none"
  } else {
    puts $channel [format "latency %s early %.2f late %.2f" $name \
      [tcl::mathfunc::min {*}$early] [tcl::mathfunc::max {*}$late]]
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
