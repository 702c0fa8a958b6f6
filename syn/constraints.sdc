# =============================================================================
# constraints.sdc : clocks and port timing of Bhilai-PDC
# =============================================================================

# The ASAP7 Liberty files count time in picoseconds, and so does this file.
# The same file serves the top level and a unit synthesized alone, so the
# clock ports are looked up by both spellings.

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

set core_period 2083
set mac_period  6400

set core_clock_port [get_ports -quiet clk_core_i]
if {[llength $core_clock_port] == 0} {
  set core_clock_port [get_ports -quiet clk_i]
}
set mac_clock_port [get_ports -quiet clk_mac_i]

create_clock -name clk_core -period $core_period $core_clock_port

if {[llength $mac_clock_port] > 0} {
  create_clock -name clk_mac -period $mac_period $mac_clock_port
}

# -----------------------------------------------------------------------------
# Port clocks
# -----------------------------------------------------------------------------

# In the layout, the ports of a unit alone are timed against virtual copies
# of its clocks. In the top they face registers of other units on the same
# balanced tree, so once the unit's tree is built the layout gives each copy
# the unit's own insertion delay as source latency. The layout configuration
# asks for the copies by BPDC_PORT_CLOCKS.
#
# Synthesis and the placement check keep the ports on the real clocks,
# because the synthesis estimate already puts the ports of a real clock
# level with its registers and gives a virtual clock without latency none of
# that tree. The top's ports stay on the real clocks too, because what
# drives them lies outside the block. The top is told by its APB select
# beside the core reset port, a pair that no unit has.
set is_top [expr {[llength [get_ports -quiet psel_i]] > 0
                  && [llength [get_ports -quiet rst_core_n_i]] > 0}]
set want_port_clocks [expr {[info exists ::env(BPDC_PORT_CLOCKS)]
                            && $::env(BPDC_PORT_CLOCKS) eq "virtual"}]

if {$is_top || !$want_port_clocks} {
  set core_port_clock clk_core
  set mac_port_clock  clk_mac
} else {
  set core_port_clock clk_core_port
  set mac_port_clock  clk_mac_port
  create_clock -name clk_core_port -period $core_period
  if {[llength $mac_clock_port] > 0} {
    create_clock -name clk_mac_port -period $mac_period
  }
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# External delays, about a fifth of each period
set core_in_max   420
set core_in_min    40
set core_out_max  420
set core_out_min   40
set mac_in_max   1300
set mac_in_min    100
set mac_out_max  1300
set mac_out_min   100

set mac_port_names {
  rx_tvalid_i rx_tdata_i rx_tkeep_i rx_tlast_i rx_tuser_i
  tx_tvalid_o tx_tdata_o tx_tkeep_o tx_tlast_o tx_tuser_o tx_tready_i
  mac_time_i mac_time_o ets_valid_i ets_valid_o ets_i ets_o
}

# Ports are sorted by their name without the bit index, so the same code
# works where a query returns whole buses and where it returns bits. The
# reset ports get delays of their own below.
set clock_names {clk_core_i clk_i clk_mac_i}
set core_reset_names {rst_core_n_i rst_n_i rst_free_n_i rst_array_n_i}
set mac_reset_names  {rst_mac_n_i}
set core_inputs  {}
set core_outputs {}
set mac_inputs   {}
set mac_outputs  {}

foreach port [all_inputs] {
  set name [get_full_name $port]
  regsub {\[.*$} $name {} base
  if {[lsearch -exact [concat $clock_names $core_reset_names $mac_reset_names] $base] >= 0} {
    continue
  } elseif {[lsearch -exact $mac_port_names $base] >= 0} {
    lappend mac_inputs $port
  } else {
    lappend core_inputs $port
  }
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  regsub {\[.*$} $name {} base
  if {[lsearch -exact $mac_port_names $base] >= 0} {
    lappend mac_outputs $port
  } else {
    lappend core_outputs $port
  }
}

set_input_delay  -clock $core_port_clock -max $core_in_max  $core_inputs
set_input_delay  -clock $core_port_clock -min $core_in_min  $core_inputs
set_output_delay -clock $core_port_clock -max $core_out_max $core_outputs
set_output_delay -clock $core_port_clock -min $core_out_min $core_outputs

if {[llength $mac_clock_port] > 0 && [llength $mac_inputs] > 0} {
  set_input_delay  -clock $mac_port_clock -max $mac_in_max  $mac_inputs
  set_input_delay  -clock $mac_port_clock -min $mac_in_min  $mac_inputs
}
if {[llength $mac_clock_port] > 0 && [llength $mac_outputs] > 0} {
  set_output_delay -clock $mac_port_clock -max $mac_out_max $mac_outputs
  set_output_delay -clock $mac_port_clock -min $mac_out_min $mac_outputs
}

# -----------------------------------------------------------------------------
# Record reservation
# -----------------------------------------------------------------------------

# The record store answers a reservation in the cycle it is asked, so that
# stage 4 of the receive transport writes stream state only for granted
# records. This path is kept combinational on purpose. At the top it runs
# from stage 4 registers of the receive transport (resv_valid_o,
# resv_count_o) through the free-count compare of the record store
# (resv_ok_o) back into stage 4 (resv_ok_i), all in one cycle. The cycle is
# split into three budgets, one per leg, each above the leg's delay in the
# placement check of its unit alone (receive transport 95 ps out and 604 ps
# in, record store 403 ps through), and a unit timed alone sees the other
# two legs as its port delays.
set resv_out_leg   350
set resv_store_leg 800
set resv_in_leg    [expr {$core_period - $resv_out_leg - $resv_store_leg}]

set resv_store_inputs  {}
set resv_store_outputs {}
set resv_rxt_outputs   {}
set resv_rxt_inputs    {}

foreach port [all_inputs] {
  regsub {\[.*$} [get_full_name $port] {} base
  if {$base eq "resv_valid_i" || $base eq "resv_count_i"} {
    lappend resv_store_inputs $port
  } elseif {$base eq "resv_ok_i"} {
    lappend resv_rxt_inputs $port
  }
}
foreach port [all_outputs] {
  regsub {\[.*$} [get_full_name $port] {} base
  if {$base eq "resv_ok_o"} {
    lappend resv_store_outputs $port
  } elseif {$base eq "resv_valid_o" || $base eq "resv_count_o"} {
    lappend resv_rxt_outputs $port
  }
}

if {[llength $resv_store_inputs] > 0} {
  set_input_delay -clock $core_port_clock -max $resv_out_leg $resv_store_inputs
}
if {[llength $resv_store_outputs] > 0} {
  set_output_delay -clock $core_port_clock -max $resv_in_leg $resv_store_outputs
}
if {[llength $resv_rxt_outputs] > 0} {
  set_output_delay -clock $core_port_clock -max [expr {$resv_store_leg + $resv_in_leg}] \
    $resv_rxt_outputs
}
if {[llength $resv_rxt_inputs] > 0} {
  set_input_delay -clock $core_port_clock -max [expr {$resv_out_leg + $resv_store_leg}] \
    $resv_rxt_inputs
}

# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------

# In the top, the core reset port of a unit is driven by the unit's release
# register (bpdc_rst_stage), which the placer puts among the unit's loads,
# and the MAC reset port by the MAC reset synchronizer, which serves three
# units. A unit alone therefore times its reset ports as inputs of their own
# clock, so that recovery and removal are checked. The core budget is the
# clock-to-output delay of the release register, and the MAC budget that of
# the other MAC inputs. Both minimums lie below the register's delay at BC.
set core_reset_max  150
set core_reset_min   30
set mac_reset_max  1300
set mac_reset_min    30

set core_reset_ports [get_ports -quiet $core_reset_names]
set mac_reset_ports  [get_ports -quiet $mac_reset_names]

if {[llength $core_reset_ports] > 0} {
  set_input_delay -clock $core_port_clock -max $core_reset_max $core_reset_ports
  set_input_delay -clock $core_port_clock -min $core_reset_min $core_reset_ports
}
if {[llength $mac_clock_port] > 0 && [llength $mac_reset_ports] > 0} {
  set_input_delay -clock $mac_port_clock -max $mac_reset_max $mac_reset_ports
  set_input_delay -clock $mac_port_clock -min $mac_reset_min $mac_reset_ports
}

# The reset pins of the top assert asynchronously and are released through
# bpdc_rst_sync in their own domain
if {$is_top} {
  set_false_path -from [concat $core_reset_ports $mac_reset_ports]
}

# The PPS input has no relation to either clock and is sampled by bpdc_sync
set pps_port [get_ports -quiet pps_i]
if {[llength $pps_port] > 0} {
  set_false_path -from $pps_port
}

# -----------------------------------------------------------------------------
# Release of the one-port array groups
# -----------------------------------------------------------------------------

# The input and read stages of a one-port macro array get two cycles of
# recovery from their unit's release register, because the groups of the
# array spread across the die. In the first cycle after the release the D
# input of each such register is low. The enables and the read flag load
# en_i, which bpdc_ram_sp asserts is low in that cycle, and the group read
# flags load the read flag, which is still held in reset. A register whose
# release arrives late therefore keeps its reset value. Hold stays on the
# launch edge. A unit alone takes the release from its core reset ports.
set group_release_ends [get_pins -quiet {
  *.u_macro.g_group*.g_in_stage.en_q*/RESETN
  *.u_macro.g_group*.g_mux_stage.any_read_q*/RESETN
  *.u_macro.g_track_in.read_q*/RESETN
}]
if {$is_top} {
  set release_starts [get_cells -quiet {*.u_rst_stage.stage_q*}]
} else {
  set release_starts $core_reset_ports
}
if {[llength $group_release_ends] > 0 && [llength $release_starts] > 0} {
  set_multicycle_path -setup 2 -from $release_starts -to $group_release_ends
  set_multicycle_path -hold 1 -from $release_starts -to $group_release_ends
}

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------

# Every path between the two clocks passes bpdc_sync or bpdc_fifo_async.
# Each is limited to one period of its destination clock, without clock
# latency, which keeps the margin of one destination edge that the reset
# handshake of the FIFO relies on. Hold has no meaning between unrelated
# edges and is not checked there.
if {[llength $mac_clock_port] > 0} {
  set core_clocks [get_clocks -quiet [list clk_core $core_port_clock]]
  set mac_clocks  [get_clocks -quiet [list clk_mac $mac_port_clock]]

  set_max_delay -ignore_clock_latency $mac_period  -from $core_clocks -to $mac_clocks
  set_max_delay -ignore_clock_latency $core_period -from $mac_clocks  -to $core_clocks
  set_false_path -hold -from $core_clocks -to $mac_clocks
  set_false_path -hold -from $mac_clocks  -to $core_clocks

  # A core-side Gray pointer can step in every core cycle, so its bits must
  # reach the MAC side within one core period of each other or a sample may
  # mix two steps. Pointers in both directions get the core period.
  set gray_starts [get_cells -quiet {*.wr_gray_q* *.rd_gray_q*}]
  set gray_ends   [get_cells -quiet {*.u_wr_ptr_to_rd.stage_q* *.u_rd_ptr_to_wr.stage_q*}]
  if {[llength $gray_starts] > 0 && [llength $gray_ends] > 0} {
    set_max_delay -ignore_clock_latency $core_period -from $gray_starts -to $gray_ends
  }
}
