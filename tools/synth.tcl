# =============================================================================
# synth.tcl : gatesyn synthesis of the top or one unit on ASAP7
# =============================================================================

# Words are name=value: top, flist, sdc (one or more files), out, libs,
# macro_libs, dont_use, defines, params, threads, effort, seed, die_margin,
# stages.

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------

array set opt {
  defines    {}
  params     {}
  macro_libs {}
  dont_use   {}
  threads    8
  effort     medium
  seed       0
  die_margin 0
  stages     {}
}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: expected name=value, got '$word'"
  }
  set opt([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach name {top flist sdc out libs} {
  if {![info exists opt($name)]} {
    error "synth.tcl: $name= is missing"
  }
}

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------

set sources  {}
set includes {}
set params   {}
set defines  {}

proc read_flist {path} {
  global sources includes params defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all {//[^\n]*} $text {} text
  regsub -all {#[^\n]*} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      read_flist [lindex $words $index]
    } elseif {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} { lappend includes $dir }
      }
    } elseif {[string match +define+* $word]} {
      foreach define [split [string range $word 8 end] +] {
        if {$define ne ""} { lappend defines $define }
      }
    } elseif {[string match -G* $word]} {
      lappend params [string range $word 2 end]
    } elseif {[string match -D* $word]} {
      lappend defines [string range $word 2 end]
    } elseif {[string match -I* $word]} {
      lappend includes [string range $word 2 end]
    } else {
      lappend sources $word
    }
  }
}

read_flist $opt(flist)
set defines  [concat $defines $opt(defines)]

# Sizes in the file lists are parameters of bpdc_top, and a unit keeps its
# own unless params= names them
if {$opt(top) ne "bpdc_top"} {
  set params {}
}
set params [concat $params $opt(params)]

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

# The first library sets the time unit, so the macros come last
set_thread_count $opt(threads)
read_liberty {*}$opt(libs)
if {[llength $opt(macro_libs)] > 0} {
  read_liberty {*}$opt(macro_libs)
}
if {[llength $opt(dont_use)] > 0} {
  set_dont_use $opt(dont_use)
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

set read_args [list -top $opt(top)]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach define $defines {
  lappend read_args -define $define
}
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$sources

# Registers keep their polarity so that the netlist compares with the RTL
set_design_rules -same_polarity

# The layout's constraints first, then any that only synthesis reads
foreach sdc_file $opt(sdc) {
  read_sdc $sdc_file
}

# -----------------------------------------------------------------------------
# Synthesis and reports
# -----------------------------------------------------------------------------

# Paths whose wires cross much of the die keep up to this share of the
# period free for what placement adds to them
if {$opt(die_margin) > 0} {
  set_layout_estimate -figures [list margin_die $opt(die_margin)]
}

file mkdir $opt(out)
if {$opt(stages) ne ""} {
  # Inner stages guide the equivalence check of the netlist
  file mkdir $opt(stages)
  synthesize -effort $opt(effort) -seed $opt(seed) -stages $opt(stages)
} else {
  synthesize -effort $opt(effort) -seed $opt(seed)
}

write_netlist $opt(out)/netlist.v
report_results                  > $opt(out)/results.rpt
report_cell_usage               > $opt(out)/cells.rpt
report_memories                 > $opt(out)/memories.rpt
report_estimate                 > $opt(out)/estimate.rpt
report_worst_slack -max         > $opt(out)/slack.rpt
report_checks -path_count 1     > $opt(out)/timing.rpt
report_checks -path_count 20 -format end >> $opt(out)/timing.rpt
