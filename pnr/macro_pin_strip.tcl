# ============================================================================
# macro_pin_strip.tcl : M5 blockages over the macro pin strips
# ============================================================================
# The register files leave M4 open between their pin column and their M4
# obstruction, where their own power bars start 48 nm from the edge. The
# router once took a pin into that strip and dropped a via to an M5 track
# 36 nm inside the macro, and the M4 patch of that via broke the spacing to
# the power bar and the end-of-line rule against the obstruction. Every M5
# track whose centre lies in the strip is blocked, so that each pin is left
# on the channel side. This runs just before detailed routing, to keep the
# placement of every unit as it was.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set pin_layer [$tech findLayer M4]
set via_layer [$tech findLayer M5]
set half_width [expr {[$via_layer getWidth] / 2}]
set tracks [[$block findTrackGrid $via_layer] getGridX]

# ----------------------------------------------------------------------------
# Strip of one master
# ----------------------------------------------------------------------------
# Returns the open M4 strip in the coordinates of the master, between the
# inner edge of the pins on its left edge and the M4 obstruction beyond.
proc pin_strip {master pin_layer} {
  set pin_edge -1
  foreach mterm [$master getMTerms] {
    if {[lsearch -exact {POWER GROUND} [$mterm getSigType]] >= 0} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] eq $pin_layer && [$box xMin] == 0} {
          set pin_edge [expr {max($pin_edge, [$box xMax])}]
        }
      }
    }
  }
  if {$pin_edge < 0} {
    return {}
  }

  set obstruction_edge [$master getWidth]
  foreach box [$master getObstructions] {
    if {[$box getTechLayer] eq $pin_layer && [$box xMax] > $pin_edge} {
      set obstruction_edge [expr {min($obstruction_edge, max($pin_edge, [$box xMin]))}]
    }
  }
  if {$obstruction_edge <= $pin_edge} {
    return {}
  }
  return [list $pin_edge $obstruction_edge]
}

# ----------------------------------------------------------------------------
# Blockages
# ----------------------------------------------------------------------------
set count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set strip [pin_strip $master $pin_layer]
  if {[llength $strip] == 0} {
    continue
  }
  lassign $strip inner outer

  set box [$inst getBBox]
  if {[lsearch -exact {R0 MX} [$inst getOrient]] >= 0} {
    set left [expr {[$box xMin] + $inner}]
    set right [expr {[$box xMin] + $outer}]
  } else {
    set left [expr {[$box xMax] - $outer}]
    set right [expr {[$box xMax] - $inner}]
  }

  foreach track $tracks {
    if {$track > $left && $track < $right} {
      odb::dbObstruction_create $block $via_layer \
        [expr {$track - $half_width}] [$box yMin] \
        [expr {$track + $half_width}] [$box yMax]
      incr count
    }
  }
}
puts "macro_pin_strip.tcl: $count M5 tracks blocked over macro pin strips"
