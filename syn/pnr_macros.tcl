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
set gap 2.0
set register_channel 12.0
set ram_channel 6.0

proc macro_names { master_name } {
  set names {}
  foreach inst [[ord::get_db_block] getInsts] {
    if { [[$inst getMaster] getName] eq $master_name } {
      lappend names [$inst getName]
    }
  }
  return [lsort -dictionary $names]
}

proc on_grid { x origin grid } {
  return [expr { $origin + floor(($x - $origin) / $grid + 1e-6) * $grid }]
}

proc master_size { master_name } {
  set master [[ord::get_db] findMaster $master_name]
  set dbu [expr { double([[ord::get_db_block] getDbUnitsPerMicron]) }]
  return [list [expr { [$master getWidth] / $dbu }] [expr { [$master getHeight] / $dbu }]]
}

proc place_columns { names height lefts orientation bottom top gap } {
  set column 0
  set y $bottom
  foreach name $names {
    if { $y + $height > $top } {
      incr column
      set y $bottom
    }
    if { $column >= [llength $lefts] } {
      error "no column left for $name"
    }
    place_macro -macro_name $name -location [list [lindex $lefts $column] $y] \
      -orientation $orientation
    [[ord::get_db_block] findInst $name] setPlacementStatus LOCKED
    set y [expr { $y + $height + $gap }]
  }
}

# REGISTER FILES
# Columns from the left core edge, pins to the right (MY), each facing a channel of cells.
set names [macro_names fakeregfile_128x64]
if { [llength $names] > 0 } {
  lassign [master_size fakeregfile_128x64] width height
  set lefts {}
  for {set column 0} {$column < 8} {incr column} {
    lappend lefts [on_grid [expr { $core_left + $column * ($width + $register_channel) }] \
      $core_left $x_grid]
  }
  place_columns $names $height $lefts MY $core_bottom $core_top $gap
}

# RAMS
# Columns from the right core edge, pins to the left (R0).
set names [macro_names fakeram_256x64]
if { [llength $names] > 0 } {
  lassign [master_size fakeram_256x64] width height
  set lefts {}
  for {set column 0} {$column < 8} {incr column} {
    lappend lefts [on_grid [expr { $core_right - $width - $column * ($width + $ram_channel) }] \
      $core_left $x_grid]
  }
  place_columns $names $height $lefts R0 $core_bottom $core_top $gap
}
