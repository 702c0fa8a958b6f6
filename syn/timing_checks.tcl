# =============================================================================
# timing_checks.tcl : recovery, removal and clock crossing lines
# =============================================================================

# write_async_checks CHANNEL {LABEL SCENE ...} writes one line per check and
# corner. An empty SCENE times the design's only corner. A check that finds
# no timed path prints none, which the summaries count as a failure.
proc write_async_checks {channel corners} {
  set async_pins  [all_registers -async_pins]
  set core_clocks [get_clocks -quiet {clk_core clk_core_port}]
  set mac_clocks  [get_clocks -quiet {clk_mac clk_mac_port}]
  set gray_starts [get_cells -quiet {*.wr_gray_q* *.rd_gray_q*}]
  set gray_ends   [get_cells -quiet {*.u_wr_ptr_to_rd.stage_q* *.u_rd_ptr_to_wr.stage_q*}]

  # Recovery and removal at any asynchronous set or clear pin
  foreach {label scene} $corners {
    set scene_args [expr {$scene eq "" ? {} : [list -scenes $scene]}]
    foreach {check limit} {recovery max removal min} {
      set paths {}
      if {[llength $async_pins] > 0} {
        set paths [find_timing_paths -to $async_pins -path_delay $limit {*}$scene_args \
                     -group_path_count 1 -sort_by_slack]
      }
      set worst [worst_path $paths]
      if {$worst eq ""} {
        puts $channel "$check $label none"
      } else {
        puts $channel [format "%s %s wns %.2f pins %d from %s to %s" $check $label \
          [get_property $worst slack] [llength $async_pins] \
          [get_full_name [get_property $worst startpoint]] \
          [get_full_name [get_property $worst endpoint]]]
      }
    }
  }

  # Paths between the clocks in each direction, and the Gray pointers
  # among them, against their delay limits. A design with a MAC clock port
  # but no MAC clock prints none for each kind.
  if {[llength [get_ports -quiet clk_mac_i]] == 0} {
    puts $channel "crossing none"
    return
  }
  foreach {label scene} $corners {
    set scene_args [expr {$scene eq "" ? {} : [list -scenes $scene]}]
    foreach {kind from to} [list core_mac $core_clocks $mac_clocks \
                                 mac_core $mac_clocks $core_clocks \
                                 gray $gray_starts $gray_ends] {
      set paths {}
      if {[llength $from] > 0 && [llength $to] > 0} {
        set paths [find_timing_paths -from $from -to $to -path_delay max {*}$scene_args \
                     -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
      }
      set worst [worst_path $paths]
      if {$worst eq ""} {
        puts $channel "crossing $label $kind none"
      } else {
        puts $channel [format "crossing %s %s wns %.2f ends %d from %s to %s" $label $kind \
          [get_property $worst slack] [llength $paths] \
          [get_full_name [get_property $worst startpoint]] \
          [get_full_name [get_property $worst endpoint]]]
      }
    }
  }
}

proc worst_path {paths} {
  set worst ""
  foreach path $paths {
    if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  return $worst
}
