# =============================================================================
# place_check.tcl : placed timing of a synthesized netlist
# =============================================================================

# Global placement and design repair only, under ideal clocks, so that wire
# and fan-out delays are seen before the full layout flow is run.

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# Threads are capped on a shared machine, and left to the tool otherwise
if {[info exists ::env(PLACE_THREADS)]} {
  set_thread_count $::env(PLACE_THREADS)
}

read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(SYNTH_NETLIST_FILES)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl
set_dont_use $::env(DONT_USE_CELLS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

initialize_floorplan -utilization $::env(CORE_UTILIZATION) -aspect_ratio 1 \
  -core_space 2 -site $::env(PLACE_SITE)
source $::env(PLATFORM_DIR)/openRoad/make_tracks.tcl
place_pins -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V)

set macro_count 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macro_count
  }
}
if {$macro_count > 0} {
  rtl_macro_placer -halo_width $::env(MACRO_PLACE_HALO)
}

global_placement -timing_driven -density $::env(PLACE_DENSITY)

# -----------------------------------------------------------------------------
# Repair and reports
# -----------------------------------------------------------------------------

estimate_parasitics -placement
repair_design

set reports $::env(REPORTS_DIR)
report_worst_slack -max > $reports/place_slack.rpt
report_tns >> $reports/place_slack.rpt
report_checks -path_delay max -format full > $reports/place_timing.rpt
report_checks -path_delay max -group_path_count 40 -format end > $reports/place_ends.rpt
report_design_area >> $reports/place_slack.rpt

# Worst end in each unit, or in each block of a unit synthesized alone.
# The units under u_align_path are named one level down, so each keeps its
# own line.
set units {}
foreach cell [get_cells -quiet u_*] {
  if {[regexp {^((?:u_align_path\.)?u_[a-z0-9_]+)\.} [get_full_name $cell] -> unit]} {
    dict set units $unit 1
  }
}

set ends {}
set channel [open $reports/place_units.rpt w]
foreach unit [lsort [dict keys $units]] {
  set worst ""
  foreach path [find_timing_paths -to [get_cells $unit.*] -group_path_count 1] {
    if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  if {$worst ne ""} {
    set end [get_property $worst endpoint]
    lappend ends $end
    puts $channel [format "%-20s %10.2f  %s" $unit [get_property $worst slack] \
      [get_full_name $end]]
  }
}
close $channel

foreach end $ends {
  report_checks -to $end -format full >> $reports/place_units.rpt
}

# Every setup end of the core clock within the spread that unchanged RTL
# shows between placements, one line each, with its start point
set near_margin 250
set channel [open $reports/place_near.rpt w]
puts $channel [format "%-10s %s -> %s" "slack" "start" "end"]
foreach path [find_timing_paths -path_delay max -slack_max $near_margin \
                -group_path_count 100000 -endpoint_path_count 1] {
  set start [get_property $path startpoint]
  set end   [get_property $path endpoint]
  puts $channel [format "%10.2f %s -> %s" [get_property $path slack] \
    [get_full_name $start] [get_full_name $end]]
}
close $channel

# Recovery ends of the unit release registers, or of the core reset port of
# a unit alone. The input and read stages of the one-port arrays, which the
# constraints give two cycles, are listed apart from every other end.
set release_starts [get_cells -quiet {*.u_rst_stage.stage_q*}]
if {[llength $release_starts] == 0} {
  set release_starts [get_ports -quiet {rst_n_i rst_core_n_i rst_free_n_i rst_array_n_i}]
}
set group_release_ends [get_pins -quiet {
  *.u_macro.g_group*.g_in_stage.en_q*/RESETN
  *.u_macro.g_group*.g_mux_stage.any_read_q*/RESETN
  *.u_macro.g_track_in.read_q*/RESETN
}]
set channel [open $reports/place_release.rpt w]
puts $channel "release starts [llength $release_starts], relaxed array stage resets [llength $group_release_ends]"
close $channel
if {[llength $release_starts] > 0 && [llength $group_release_ends] > 0} {
  report_checks -path_delay max -from $release_starts -to $group_release_ends \
    -format full >> $reports/place_release.rpt
  report_checks -path_delay max -from $release_starts -to $group_release_ends \
    -group_path_count 40 -format end >> $reports/place_release.rpt
}
if {[llength $release_starts] > 0} {
  report_checks -path_delay max -from $release_starts -group_path_count 40 \
    -format end >> $reports/place_release.rpt
}

# Worst recovery, removal and clock crossing paths
source [file join [file dirname [info script]] timing_checks.tcl]
set channel [open $reports/place_async.rpt w]
write_async_checks $channel {WC {}}
close $channel
