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

proc macro_names { master_name } {
  set names {}
  foreach inst [[ord::get_db_block] getInsts] {
    if { [[$inst getMaster] getName] eq $master_name } {
      lappend names [$inst getName]
    }
  }
  return [lsort -dictionary $names]
}

proc up_to_grid { x origin grid } {
  return [expr { $origin + ceil(($x - $origin) / $grid - 1e-6) * $grid }]
}

proc master_size { master_name } {
  set master [[ord::get_db] findMaster $master_name]
  set dbu [expr { double([[ord::get_db_block] getDbUnitsPerMicron]) }]
  return [list [expr { [$master getWidth] / $dbu }] [expr { [$master getHeight] / $dbu }]]
}

proc place_column { names left orientation bottom pitch } {
  set y $bottom
  foreach name $names {
    place_macro -macro_name $name -location [list $left $y] -orientation $orientation
    [[ord::get_db_block] findInst $name] setPlacementStatus LOCKED
    set y [expr { $y + $pitch }]
  }
}

# COLUMNS
# Every macro has its pins on one edge. The register files are mirrored (MY) so that their pins
# face right, and the RAMs keep R0 with their pins to the left. A register-file column and a RAM
# column face each other across one channel of cells, and each pair stands back to back with the
# next, so that every channel serves two rows of pins.
set register_masters {fakeregfile_128x64}
set ram_masters {fakeram_256x64 fakeram7_256x32}
set kinds {}
set register_columns {}
set ram_columns {}
foreach master [concat $register_masters $ram_masters] {
  set names [macro_names $master]
  if { [llength $names] == 0 } {
    continue
  }
  set orientation [expr { $master in $register_masters ? "MY" : "R0" }]
  lassign [master_size $master] width height
  set per_column [expr { int(floor(($core_top - $core_bottom + $gap) / ($height + $gap))) }]
  if { $per_column < 1 } {
    error "the core is lower than $master"
  }
  dict set kinds $master [dict create width $width pitch [expr { $height + $gap }] \
    orientation $orientation]
  for {set first 0} {$first < [llength $names]} {incr first $per_column} {
    set column [list $master [lrange $names $first [expr { $first + $per_column - 1 }]]]
    if { $master in $register_masters } {
      lappend register_columns $column
    } else {
      lappend ram_columns $column
    }
  }
}

# Column order from the left edge: pairs first, then the columns left over, each behind its own
# channel. An item is a column {master names} or a space (channel or gap).
set pairs [expr { min([llength $register_columns], [llength $ram_columns]) }]
set items {}
for {set pair 0} {$pair < $pairs} {incr pair} {
  if { $pair > 0 } {
    lappend items gap
  }
  lappend items [lindex $register_columns $pair] channel [lindex $ram_columns $pair]
}
foreach column [lrange $ram_columns $pairs end] {
  lappend items channel $column
}
foreach column [lrange $register_columns $pairs end] {
  lappend items gap $column channel
}

# CHANNEL WIDTH
# The widest channel on the grid that still fits every column in the core.
proc column_lefts { items kinds channel gap origin grid } {
  set x $origin
  set lefts {}
  foreach item $items {
    switch -- $item {
      channel { set x [expr { $x + $channel }] }
      gap { set x [expr { $x + $gap }] }
      default {
        set x [up_to_grid $x $origin $grid]
        lappend lefts $x
        set x [expr { $x + [dict get $kinds [lindex $item 0] width] }]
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
    default { set fixed [expr { $fixed + [dict get $kinds [lindex $item 0] width] }] }
  }
}
set channel [expr { floor(($core_right - $core_left - $fixed) / $channels / $x_grid) * $x_grid }]
while { 1 } {
  lassign [column_lefts $items $kinds $channel $gap $core_left $x_grid] lefts right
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
set column 0
foreach item $items {
  if { $item in {channel gap} } {
    continue
  }
  lassign $item master names
  place_column $names [lindex $lefts $column] [dict get $kinds $master orientation] \
    $core_bottom [dict get $kinds $master pitch]
  incr column
}
