set block [ord::get_db_block]
set dbu [expr { double([$block getDbUnitsPerMicron]) }]
set core [$block getCoreArea]
set core_left [expr { [$core xMin] / $dbu }]
set core_bottom [expr { [$core yMin] / $dbu }]
set core_right [expr { [$core xMax] / $dbu }]
set core_top [expr { [$core yMax] / $dbu }]

# Every macro sits on a 0.432 um grid in x from the core edge, a common multiple of the M3 and
# M5 track pitches and the site width. From there the router reaches every register-file pin
# cleanly. At other positions it left hundreds of spacing violations between the pin stubs and
# the macro's own M4 supply straps.
set x_grid 0.432
set gap 2.0  ;# between macros, inside their halos

proc up_to_grid { x origin grid } {
  return [expr { $origin + ceil(($x - $origin) / $grid - 1e-6) * $grid }]
}

proc down_to_grid { x origin grid } {
  return [expr { $origin + floor(($x - $origin) / $grid + 1e-6) * $grid }]
}

proc master_size { master } {
  set dbu [expr { double([[ord::get_db_block] getDbUnitsPerMicron]) }]
  return [list [expr { [$master getWidth] / $dbu }] [expr { [$master getHeight] / $dbu }]]
}

proc register_file { master_name } {
  return [string match fakeregfile* $master_name]
}

# MACROS BY MASTER
# Every macro of the platform has all its pins on its left edge. Masters are taken tallest first.
set masters {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  set name [$master getName]
  if { ![dict exists $masters $name] } {
    lassign [master_size $master] width height
    dict set masters $name [dict create width $width height $height names {}]
  }
  dict with masters $name {
    lappend names [$inst getName]
  }
}
set by_height {}
foreach name [lsort -dictionary [dict keys $masters]] {
  lappend by_height [list [dict get $masters $name height] $name]
}
set master_order {}
foreach entry [lsort -real -decreasing -index 0 $by_height] {
  lappend master_order [lindex $entry 1]
}

# COLUMNS
# A master fills whole columns from the bottom core edge as far as it can. The macros left over
# from every master share the last columns, tallest first, each going into the first column
# with room. A column is a list of {master name} pairs.
set height_left [expr { $core_top - $core_bottom + $gap }]
set columns {}
set rest {}
foreach master $master_order {
  set names [lsort -dictionary [dict get $masters $master names]]
  set pitch [expr { [dict get $masters $master height] + $gap }]
  set per_column [expr { int(floor($height_left / $pitch + 1e-6)) }]
  if { $per_column < 1 } {
    error "the core is lower than $master"
  }
  while { [llength $names] >= $per_column } {
    set column {}
    foreach name [lrange $names 0 [expr { $per_column - 1 }]] {
      lappend column [list $master $name]
    }
    lappend columns $column
    set names [lrange $names $per_column end]
  }
  foreach name $names {
    lappend rest [list $master $name]
  }
}

proc column_height { column masters gap } {
  set height 0.0
  foreach macro $column {
    set height [expr { $height + [dict get $masters [lindex $macro 0] height] + $gap }]
  }
  return $height
}

set shared {}
foreach macro $rest {
  set pitch [expr { [dict get $masters [lindex $macro 0] height] + $gap }]
  set placed 0
  for {set index 0} {$index < [llength $shared]} {incr index} {
    set column [lindex $shared $index]
    if { [column_height $column $masters $gap] + $pitch <= $height_left + 1e-6 } {
      lset shared $index [concat $column [list $macro]]
      set placed 1
      break
    }
  }
  if { !$placed } {
    lappend shared [list $macro]
  }
}
set columns [concat $columns $shared]

# A register file facing left is set off the grid by the amount that a mirrored one's pins are,
# so that its pins meet the tracks as in the mirrored orientation. On the grid itself the router
# left some 100 violations at every such macro, in trials and in the block.
proc left_offset { master masters grid } {
  if { ![register_file $master] } {
    return 0.0
  }
  set width [dict get $masters $master width]
  return [expr { $width - floor($width / $grid + 1e-6) * $grid }]
}

proc column_width { item masters grid } {
  lassign $item facing column
  set width 0.0
  foreach macro $column {
    set master [lindex $macro 0]
    set offset [expr { $facing eq "left" ? [left_offset $master $masters $grid] : 0.0 }]
    set width [expr { max($width, [dict get $masters $master width] + $offset) }]
  }
  return $width
}

# PAIRS
# Two columns face each other across one channel of cells, the left one mirrored (MY) so that
# its pins face right, and each pair stands back to back with the next. Columns of register
# files alone take the left place and the others the right, as register files and RAMs stood
# before. Columns of one family left over pair among themselves, and a last single column faces
# left behind a channel of its own. An item is a column {facing macros} or a space (channel or
# gap).
set register_columns {}
set other_columns {}
foreach column $columns {
  set registers_only 1
  foreach macro $column {
    if { ![register_file [lindex $macro 0]] } {
      set registers_only 0
    }
  }
  if { $registers_only } {
    lappend register_columns $column
  } else {
    lappend other_columns $column
  }
}
set pairs [expr { min([llength $register_columns], [llength $other_columns]) }]
set ordered {}
for {set index 0} {$index < $pairs} {incr index} {
  lappend ordered [lindex $register_columns $index] [lindex $other_columns $index]
}
set ordered [concat $ordered [lrange $register_columns $pairs end] \
  [lrange $other_columns $pairs end]]

set items {}
for {set index 0} {$index < [llength $ordered]} {incr index 2} {
  if { $index > 0 } {
    lappend items gap
  }
  if { $index + 1 < [llength $ordered] } {
    lappend items [list right [lindex $ordered $index]] channel \
      [list left [lindex $ordered [expr { $index + 1 }]]]
  } else {
    lappend items channel [list left [lindex $ordered $index]]
  }
}

# CHANNEL WIDTH
# The widest channel on the grid that still fits every column in the core.
proc column_lefts { items masters channel gap origin grid } {
  set x $origin
  set lefts {}
  foreach item $items {
    switch -- $item {
      channel { set x [expr { $x + $channel }] }
      gap { set x [expr { $x + $gap }] }
      default {
        set x [up_to_grid $x $origin $grid]
        lappend lefts $x
        set x [expr { $x + [column_width $item $masters $grid] }]
      }
    }
  }
  return [list $lefts $x]
}

set channels [llength [lsearch -all -exact $items channel]]
set fixed 0.0
foreach item $items {
  switch -- $item {
    channel {}
    gap { set fixed [expr { $fixed + $gap }] }
    default { set fixed [expr { $fixed + [column_width $item $masters $x_grid] }] }
  }
}
set channel [expr { floor(($core_right - $core_left - $fixed) / $channels / $x_grid) * $x_grid }]
while { 1 } {
  lassign [column_lefts $items $masters $channel $gap $core_left $x_grid] lefts right
  if { $right <= $core_right + 1e-6 } {
    break
  }
  set channel [expr { $channel - $x_grid }]
}
if { $channel < 2 * $gap + $x_grid } {
  error "the core is too narrow for the macro columns"
}
puts [format "Macro columns: %d, channels of %.3f um" [llength $lefts] $channel]

# PLACEMENT
# A column facing left keeps its macros at R0 against its left edge. A column facing right
# mirrors them and sets each as far right as the grid allows, so that the pins of a narrower
# macro are still near the channel.
set index 0
foreach item $items {
  if { $item in {channel gap} } {
    continue
  }
  lassign $item facing column
  set left [lindex $lefts $index]
  set width [column_width $item $masters $x_grid]
  set y $core_bottom
  foreach macro $column {
    lassign $macro master name
    if { $facing eq "left" } {
      set x [expr { $left + [left_offset $master $masters $x_grid] }]
      set orientation R0
    } else {
      set x [down_to_grid [expr { $left + $width - [dict get $masters $master width] }] \
        $core_left $x_grid]
      set orientation MY
    }
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    [$block findInst $name] setPlacementStatus LOCKED
    set y [expr { $y + [dict get $masters $master height] + $gap }]
  }
  incr index
}
