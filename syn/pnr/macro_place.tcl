# Macro floorplan of brd_top at Z = 32, P = 8

# Geometry in um
# A fakeram7_64x256 has all of its signal pins on M4 along its left edge, so
# the macros stand in pairs of columns whose pin edges face each other across
# a routing channel. The left column is mirrored (MY) and the right one is
# not. A pair is four macros high. The channel buffers fill the top band and
# the APP, row-state and extrinsic banks the bottom band, which leaves the
# middle of the core and the channels to the standard cells.
set macro_width 33.25
set macro_height 46.8
set pair_rows 4
set pair_gap 1.08
set row_gap 2.16
set core_edge 2.16
set x_grid 0.432
set y_grid 0.048

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

proc snap {value grid} {
  return [expr {round($value / $grid) * $grid}]
}

# Macros by array
# Each list holds the pair slots in order: the left column from the band's
# outer edge inwards, then the right column.
set buffer_slots {}
set state_slots {}
set app_slots {}
set ext_slots {}
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { [regexp {gen_buffer\\?\[(\d+)\\?\]\.gen_bank\\?\[(\d+)\\?\]} $name -> buffer bank] } {
    lappend buffer_slots [list $buffer $bank $name]
  } elseif { [regexp {gen_app_bank\\?\[(\d+)\\?\]\.gen_sub\\?\[(\d+)\\?\]} $name -> bank sub] } {
    lappend app_slots [list $bank $sub $name]
  } elseif { [regexp {gen_state_lane\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]} $name -> lane col] } {
    lappend state_slots [list $lane $col $name]
  } elseif { [regexp {gen_ext_bank\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]} $name -> bank col] } {
    lappend ext_slots [list $col $bank $name]
  } else {
    error "macro $name belongs to no array of the floorplan"
  }
}
foreach {array count} {buffer_slots 48 app_slots 16 state_slots 16 ext_slots 15} {
  if { [llength [set $array]] != $count } {
    error "$array holds [llength [set $array]] macros, the floorplan expects $count"
  }
}

# Column pairs of one band
# A pair is filled from a list of names in slot order. The first four go
# down the left column and the rest down the right column. Stacked macros
# keep a gap of 2.16 um. Where they touched, the wires to the pins beside
# the shared edge broke the M4 spacing to the macros' supply stripes.
proc place_pair {names x y_outer direction} {
  global macro_width macro_height pair_rows pin_channel row_gap x_grid y_grid
  set x_left [snap $x $x_grid]
  set x_right [snap [expr {$x + $macro_width + $pin_channel}] $x_grid]
  set slot 0
  foreach name $names {
    set row [expr {$slot % $pair_rows}]
    set offset [expr {$row * ($macro_height + $row_gap)}]
    if { $direction eq "down" } {
      set y [expr {$y_outer - $offset - $macro_height}]
    } else {
      set y [expr {$y_outer + $offset}]
    }
    set y [snap $y $y_grid]
    if { $slot < $pair_rows } {
      place_macro -macro_name $name -location [list $x_left $y] -orientation MY
    } else {
      place_macro -macro_name $name -location [list $x_right $y] -orientation R0
    }
    incr slot
  }
}

# Six pairs side by side in each band, centred
# Neighbouring pairs stand back to back with a gap too narrow for rows, and
# the channels take the rest of the width. Wires cross a macro sideways on
# M6 alone. With 27 um between pairs and 30 um channels, M6 overflowed at the
# pin edges of the extrinsic and row-state pairs and detailed routing left
# shorts there.
set pin_channel [expr {floor(($core_ux - $core_lx - 2 * $core_edge - 12 * $macro_width \
                               - 5 * $pair_gap) / 6.0 / $x_grid) * $x_grid}]
set pair_width [expr {2 * $macro_width + $pin_channel}]
set band_start [expr {($core_lx + $core_ux - 6 * $pair_width - 5 * $pair_gap) / 2.0}]
proc pair_x {index} {
  global band_start pair_width pair_gap
  return [expr {$band_start + $index * ($pair_width + $pair_gap)}]
}
set top_outer [snap [expr {$core_uy - $core_edge}] $y_grid]
set bottom_outer [snap [expr {$core_ly + $core_edge}] $y_grid]

# Channel buffers, top band
# The write data of a buffer goes to the even banks from one symbol slot and
# to the odd banks from the other, so each slot gets a pair and its eight
# write pins of a bit face one channel. Bank 2j + slot sits in row j mod 4 in
# every buffer, so the three copies of a bank that the read select joins lie
# side by side.
foreach buffer {0 1 2} {
  foreach slot {0 1} {
    set names {}
    foreach bank {0 2 4 6 8 10 12 14} {
      set bank [expr {$bank + $slot}]
      foreach entry $buffer_slots {
        if { [lindex $entry 0] == $buffer && [lindex $entry 1] == $bank } {
          lappend names [lindex $entry 2]
        }
      }
    }
    place_pair $names [pair_x [expr {2 * $buffer + $slot}]] $top_outer down
  }
}

# Row state, APP and extrinsic banks, bottom band
# The two macros of a row-state lane or of an APP bank share their address
# and sit across one channel in the same row. An extrinsic slice goes to the
# same data pins of all three banks, so those three are kept together.
proc by_key {entries} {
  set names {}
  foreach entry [lsort -index 0 -integer [lsort -index 1 -integer $entries]] {
    lappend names [lindex $entry 2]
  }
  return $names
}
proc lane_rows {entries} {
  set names {}
  foreach column {0 1} {
    foreach entry [lsort -index 0 -integer $entries] {
      if { [lindex $entry 1] == $column } {
        lappend names [lindex $entry 2]
      }
    }
  }
  return $names
}
set state_names [lane_rows $state_slots]
set app_names [lane_rows $app_slots]
set ext_names [by_key $ext_slots]

# Lanes 0 to 3 in one pair, lanes 4 to 7 in the next
foreach {index names} [list \
  0 [concat [lrange $state_names 0 3] [lrange $state_names 8 11]] \
  1 [concat [lrange $state_names 4 7] [lrange $state_names 12 15]] \
  2 [concat [lrange $app_names 0 3] [lrange $app_names 8 11]] \
  3 [concat [lrange $app_names 4 7] [lrange $app_names 12 15]] \
  4 [lrange $ext_names 0 7] \
  5 [lrange $ext_names 8 14]] {
  place_pair $names [pair_x $index] $bottom_outer up
}

# Keep every macro where it was put
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    $inst setPlacementStatus FIRM
  }
}
