# =============================================================================
# macro_orient.tcl : macros upright or mirrored about the y axis
# =============================================================================

# The RAM macros keep their pins on the horizontal routing tracks only in R0
# and MY. The macro placer also flips them about the x axis, which left the
# pins of the transmit path's register files off track and thousands of
# spacing violations at their edges, so every such macro is turned back in
# place.

set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set upright {MX R0 R180 MY}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set orient [$inst getOrient]
  if {![dict exists $upright $orient]} {
    continue
  }
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  set box [$inst getBBox]
  set x [expr {double([$box xMin]) / $microns}]
  set y [expr {double([$box yMin]) / $microns}]
  place_macro -macro_name [$inst getName] -location [list $x $y] \
    -orientation [dict get $upright $orient]
  $inst setPlacementStatus $status
}
