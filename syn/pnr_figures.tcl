proc append_line { file text } {
  set channel [open $file a]
  puts $channel $text
  close $channel
}

# TIMING BY CORNER
# One path a path group (clk, and asynchronous for the reset recovery and removal checks).
proc write_corner_timing { file } {
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      append_line $file "\n=== $corner $check"
      report_checks -path_delay $delay -corner $corner -group_path_count 1 \
        -format full_clock_expanded -fields {slew cap fanout} -digits 1 >> $file
    }
  }
}

# ROUTING
# A net that joins two or more pins and carries no wire is unrouted. Supply nets are drawn by
# the grid, not the router, and are left out. A wire that misses a pin is an open, which only
# design_is_routed finds, so its verdict is written as well.
proc write_routing { file } {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
    if { $pins >= 2 && [$net getWire] eq "NULL" } {
      incr unrouted
    }
  }
  append_line $file "\n=== routing"
  append_line $file "unrouted nets $unrouted"
  append_line $file "all pins joined [expr { [design_is_routed -verbose] ? "yes" : "no" }]"
}

# AREA
# Utilization counts standard cells and macros against the core, without fill, taps and
# decaps.
proc write_area { file } {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
  set macro_area 0.0
  set cell_area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
    if { [$master isBlock] } {
      set macro_area [expr { $macro_area + $area }]
    } elseif { ![$master isFiller] && [$master getType] ne "CORE_WELLTAP" } {
      set cell_area [expr { $cell_area + $area }]
    }
  }
  set utilization [expr { 100.0 * ($macro_area + $cell_area) / $core_area }]
  append_line $file "\n=== area"
  append_line $file [format "core area %.1f um^2" $core_area]
  append_line $file [format "macro area %.1f um^2" $macro_area]
  append_line $file [format "cell area %.1f um^2" $cell_area]
  append_line $file [format "utilization %.1f %%" $utilization]
}

# PORT TO PORT
# The worst path of every pair of an input and an output port, taken by bus, so that the
# port section of the specification can give each its slack and its budget.
proc write_port_paths { file } {
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set worst {}
      foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
                          -from [all_inputs] -to [all_outputs] -group_path_count 100000 \
                          -endpoint_path_count 100000 -unique_paths_to_endpoint] {
        set start [get_full_name [get_property $path_end startpoint]]
        set end [get_full_name [get_property $path_end endpoint]]
        set slack [get_property $path_end slack]
        set key [list [regsub {\[\d+\]$} $start ""] [regsub {\[\d+\]$} $end ""]]
        if { ![dict exists $worst $key] || $slack < [lindex [dict get $worst $key] 0] } {
          dict set worst $key [list $slack $start $end]
        }
      }
      append_line $file "\n=== $corner $check ports"
      append_line $file "port pairs [dict size $worst]"
      dict for {key value} $worst {
        lassign $value slack start end
        report_checks -path_delay $delay -corner $corner -from [get_ports $start] \
          -to [get_ports $end] -format full -digits 1 >> $file
      }
    }
  }
}
