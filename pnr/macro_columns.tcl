# ============================================================================
# macro_columns.tcl : macros in columns with their pins facing a channel
# ============================================================================
# The platform's register files carry all signal pins on one edge on M4,
# every third track. Placed by the macro placer, pins fell between M4
# tracks and pin edges met the back of the next macro 2 um away, and the
# router left thousands of violations there. Here the macros stand in
# columns with the pin edge turned to the left, so that every column's
# pins face a channel of standard cells.

set block [ord::get_db_block]
set dbu [$block getDefUnits]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Placement grid in um. The M4 and M5 tracks lie every 48 nm from 12 nm.
# With the origin on that grid in y, every pin sits on an M4 track. In x
# the origin lies 24 nm off the grid, so that no M5 track crosses the pin
# column and the nearest one runs 12 nm outside it. With an M5 track
# through the pins the router stacked vias of neighbouring pins on that
# one track and left end-of-line violations at every column.
set track_pitch 0.048
set offset_x    0.024

proc snap {value step offset} {
  return [expr {floor(($value - $offset) / $step) * $step + $offset}]
}

# ----------------------------------------------------------------------------
# Columns of one master
# ----------------------------------------------------------------------------
# Macros of a column sit two halos apart. The columns share the band width
# evenly, and each channel lies on the pin side of its column.
proc place_columns {block macros band_left band_width} {
  global track_pitch offset_x halo_x halo_y
  set dbu [$block getDefUnits]
  set master [[lindex $macros 0] getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]

  # Side of the signal pins
  set pin_x 0.0
  set pin_count 0
  foreach mterm [$master getMTerms] {
    if {[lsearch -exact {POWER GROUND} [$mterm getSigType]] >= 0} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_x [expr {$pin_x + ([$box xMin] + [$box xMax]) / 2.0}]
        incr pin_count
      }
    }
  }
  set pins_left [expr {$pin_x / $pin_count < [$master getWidth] / 2.0}]
  set orientation [expr {$pins_left ? "R0" : "MY"}]

  set core [$block getCoreArea]
  set core_bottom [expr {double([$core yMin]) / $dbu}]
  set core_height [expr {double([$core dy]) / $dbu}]
  set gap_y [expr {2.0 * $halo_y}]

  set rows [column_rows $height $core_height]
  set columns [expr {([llength $macros] + $rows - 1) / $rows}]
  set pitch [expr {$band_width / $columns}]
  set channel [expr {$pitch - $width}]
  if {$channel < 2.0 * $halo_x} {
    error "macro_columns.tcl: $columns columns of [$master getName] leave a channel of $channel um"
  }
  set stack [expr {$rows * $height + ($rows - 1) * $gap_y}]
  set bottom [expr {$core_bottom + ($core_height - $stack) / 2.0}]
  puts "macro_columns.tcl: [llength $macros] [$master getName] in $columns columns of $rows, channel $channel um, pins [expr {$pins_left ? "left" : "right"}] of the master, orientation $orientation"

  set index 0
  foreach inst $macros {
    set column [expr {$index / $rows}]
    set row [expr {$index % $rows}]
    set x [snap [expr {$band_left + $column * $pitch + $channel}] $track_pitch $offset_x]
    set y [snap [expr {$bottom + $row * ($height + $gap_y)}] $track_pitch 0.0]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    incr index
  }
}

proc column_rows {height core_height} {
  global halo_y
  set gap_y [expr {2.0 * $halo_y}]
  set rows [expr {int(($core_height - 2.0 * $halo_y + $gap_y) / ($height + $gap_y))}]
  if {$rows < 1} {
    error "macro_columns.tcl: a macro of $height um does not fit the core height of $core_height um"
  }
  return $rows
}

# ----------------------------------------------------------------------------
# Bands of masters
# ----------------------------------------------------------------------------
# A unit with macros of several masters splits the core into one band per
# master, side by side in the order of the master names, each as wide as
# its share of the columns. Every column gets the same pitch, whatever the
# macro width, because a narrow register file has more pins on its edge
# than a wide RAM. With bands as wide as the macros, the channel of a
# register file column was left with a short at one of its pins. A unit of
# one master gets the whole core as its band.
set groups [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict lappend groups [$master getName] $inst
  }
}

if {[dict size $groups] > 0} {
  set core [$block getCoreArea]
  set core_left [expr {double([$core xMin]) / $dbu}]
  set core_width [expr {double([$core dx]) / $dbu}]
  set core_height [expr {double([$core dy]) / $dbu}]

  set masters [lsort [dict keys $groups]]
  set shares {}
  set total 0
  foreach name $masters {
    set macros [dict get $groups $name]
    set master [[lindex $macros 0] getMaster]
    set rows [column_rows [expr {double([$master getHeight]) / $dbu}] $core_height]
    set share [expr {([llength $macros] + $rows - 1) / $rows}]
    lappend shares $share
    incr total $share
  }

  set before 0
  foreach name $masters share $shares {
    set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
      [dict get $groups $name]]
    set band_left [expr {$core_left + $core_width * (double($before) / $total)}]
    set band_width [expr {$core_width * (double($share) / $total)}]
    place_columns $block $macros $band_left $band_width
    incr before $share
  }
}
