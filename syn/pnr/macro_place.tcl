# =============================================================================
# macro_place.tcl : macro ring with a channel at every pin edge
# =============================================================================

# Every macro of the platform has its pins on one vertical edge, on M4. The
# macros are placed around the core edge, each with a channel of
# MACRO_CHANNEL um beside its pin edge. The rows are cut back by as much
# (MACRO_ROWS_HALO_X), so no cell lies in a channel and each pin edge has
# its own.

set block      [ord::get_db_block]
set core       [$block getCoreArea]
set channel    [ord::microns_to_dbu $::env(MACRO_CHANNEL)]
set gap        [ord::microns_to_dbu $::env(MACRO_GAP)]
# M4 track pitch, M5 tracks and site width of the platform
set track      [ord::microns_to_dbu 0.048]
set m5_offset  [ord::microns_to_dbu 0.012]
set m5_pitch   [ord::microns_to_dbu 0.048]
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
# Ring of columns and rows
# -----------------------------------------------------------------------------

proc snap_up {value step} {
  expr {(($value + $step - 1) / $step) * $step}
}

proc snap_down {value step} {
  expr {($value / $step) * $step}
}

# Signal pin span of a master along x, in its own coordinates
proc pin_span {master} {
  set low  [$master getWidth]
  set high 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$mterm getBBox]
    set low  [expr {min($low, [$box xMin])}]
    set high [expr {max($high, [$box xMax])}]
  }
  list $low $high
}

# Only R0 and MY are used, so a macro at a y on the track pitch keeps its
# pins on M4 tracks. The macro is then moved by whole sites in the
# direction step (1 or -1) until no M5 track crosses its 24 nm pins. Where
# one did, the router dropped a via onto the pins and left a spacing
# violation against the tile's own M4 power strips at nearly every pin.
proc place_facing {inst x y facing step} {
  global site_width m5_offset m5_pitch
  set master [$inst getMaster]
  set orient [expr {[pin_side $master] eq $facing ? "R0" : "MY"}]
  lassign [pin_span $master] low high
  set width [$master getWidth]
  for {set tries 0} {$tries < $m5_pitch} {incr tries} {
    if {$orient eq "R0"} {
      set pin_low  [expr {$x + $low}]
      set pin_high [expr {$x + $high}]
    } else {
      set pin_low  [expr {$x + $width - $high}]
      set pin_high [expr {$x + $width - $low}]
    }
    set next_track [expr {$pin_low + ($m5_offset - $pin_low) % $m5_pitch}]
    if {$next_track > $pin_high} {
      break
    }
    set x [expr {$x + $step * $site_width}]
  }
  $inst setOrient $orient
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  return $x
}

set max_width  0
set max_height 0
foreach inst $macros {
  set max_width  [expr {max($max_width, [[$inst getMaster] getWidth])}]
  set max_height [expr {max($max_height, [[$inst getMaster] getHeight])}]
}

# The left and right columns run the full core height with the pins facing
# the core, and the top and bottom rows fill the space between them with
# the pins facing the next macro of the row, so that every channel opens
# onto the core and no wire has to cross a macro. A further ring inside the
# first is used only when the first is full.
set queue  $macros
set ring   0
set placed 0

while {[llength $queue] > 0} {
  set inset_x [expr {$ring * ($max_width + $channel)}]
  set inset_y [expr {$ring * ($max_height + $channel)}]
  set left    [expr {[$core xMin] + $inset_x}]
  set right   [expr {[$core xMax] - $inset_x}]
  set bottom  [expr {[$core yMin] + $inset_y}]
  set top     [expr {[$core yMax] - $inset_y}]
  set row_start [expr {$left + $max_width + $channel}]
  set row_end   [expr {$right - $max_width - $channel}]
  if {$row_end - $row_start < $max_width + $channel || $top - $bottom < 3 * $max_height} {
    error "macros do not fit the core: [llength $queue] of [llength $macros] left in ring $ring"
  }
  set before [llength $queue]

  # Left column
  set y [snap_up $bottom $track]
  while {[llength $queue] > 0} {
    set inst [lindex $queue 0]
    set height [[$inst getMaster] getHeight]
    if {$y + $height > $top} {
      break
    }
    place_facing $inst [snap_up $left $site_width] $y right 1
    set queue [lrange $queue 1 end]
    set y [snap_up [expr {$y + $height + $gap}] $track]
  }

  # Top and bottom rows
  foreach row {top bottom} {
    set x [snap_up $row_start $site_width]
    while {[llength $queue] > 0} {
      set inst [lindex $queue 0]
      set width [[$inst getMaster] getWidth]
      set height [[$inst getMaster] getHeight]
      if {$x + $width + $channel > $row_end} {
        break
      }
      if {$row eq "top"} {
        set y [snap_down [expr {$top - $height}] $track]
      } else {
        set y [snap_up $bottom $track]
      }
      set x [place_facing $inst $x $y right 1]
      set queue [lrange $queue 1 end]
      set x [snap_up [expr {$x + $width + $channel}] $site_width]
    }
  }

  # Right column
  set y [snap_up $bottom $track]
  while {[llength $queue] > 0} {
    set inst [lindex $queue 0]
    set width [[$inst getMaster] getWidth]
    set height [[$inst getMaster] getHeight]
    if {$y + $height > $top} {
      break
    }
    place_facing $inst [snap_down [expr {$right - $width}] $site_width] $y left -1
    set queue [lrange $queue 1 end]
    set y [snap_up [expr {$y + $height + $gap}] $track]
  }

  set placed [expr {$placed + $before - [llength $queue]}]
  puts "macro_place: ring $ring holds [expr {$before - [llength $queue]}] macros"
  incr ring
}

puts "macro_place: $placed macros in $ring rings, channel $::env(MACRO_CHANNEL) um"
