# =============================================================================
# macro_place.tcl : macro columns with the pins facing the core
# =============================================================================

# Every macro of the platform has its pins on one vertical edge, on M4. The
# macros are stacked in columns at the left and right core edges, the pin
# edge turned to the core and a channel of MACRO_CHANNEL um beside it. The
# rows are cut back by as much (MACRO_ROWS_HALO_X), so no cell lies in a
# channel and each pin edge has its own.

set block      [ord::get_db_block]
set core       [$block getCoreArea]
set channel    [ord::microns_to_dbu $::env(MACRO_CHANNEL)]
set gap        [ord::microns_to_dbu $::env(MACRO_GAP)]
# M4 track pitch and site width of the platform
set track      [ord::microns_to_dbu 0.048]
set site_width [ord::microns_to_dbu 0.054]

# -----------------------------------------------------------------------------
# Macros and their pin side
# -----------------------------------------------------------------------------

proc pin_side {master} {
  set left  0
  set right 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$mterm getBBox]
    if {[$box xMin] == 0} {
      incr left
    } elseif {[$box xMax] == [$master getWidth]} {
      incr right
    }
  }
  if {$left > 0 && $right == 0} {
    return left
  }
  if {$right > 0 && $left == 0} {
    return right
  }
  error "macro master [$master getName] has pins on both vertical edges or none"
}

# Tiles of one RAM are named in row order, so they stay together
set named {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend named [list [$inst getName] $inst]
  }
}
set macros [lmap pair [lsort -dictionary -index 0 $named] {lindex $pair 1}]

# -----------------------------------------------------------------------------
# Columns
# -----------------------------------------------------------------------------

proc snap_up {value step} {
  expr {(($value + $step - 1) / $step) * $step}
}

proc snap_down {value step} {
  expr {($value / $step) * $step}
}

set left_x   [$core xMin]
set right_x  [$core xMax]
set column_y [snap_up [$core yMin] $track]
set side     left
set y        $column_y
set placed   0

foreach inst $macros {
  set master [$inst getMaster]
  set width  [$master getWidth]
  set height [$master getHeight]

  # Next column once this one is full, alternating the sides
  if {$y + $height > [$core yMax]} {
    if {$side eq "left"} {
      set left_x [expr {$left_x + $column_width + $channel}]
      set side right
    } else {
      set right_x [expr {$right_x - $column_width - $channel}]
      set side left
    }
    set y $column_y
  }
  if {$y == $column_y || $width > $column_width} {
    set column_width $width
  }

  # Pins toward the core: a left column shows its pins on the right
  set native [pin_side $master]
  if {$side eq "left"} {
    set x [snap_up $left_x $site_width]
    set orient [expr {$native eq "right" ? "R0" : "MY"}]
  } else {
    set x [snap_down [expr {$right_x - $width}] $site_width]
    set orient [expr {$native eq "left" ? "R0" : "MY"}]
  }
  if {$left_x + $width + $channel > $right_x - $width - $channel} {
    error "macro columns do not fit the core ([llength $macros] macros)"
  }

  $inst setOrient $orient
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM

  # The row above starts on an M4 track, so every pin stays on one
  set y [snap_up [expr {$y + $height + $gap}] $track]
  incr placed
}

puts "macro_place: $placed macros in columns, channel $::env(MACRO_CHANNEL) um"
