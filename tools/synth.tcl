# ARGUMENTS
lassign $argv out_dir sdc_file libraries threads units
set sources [lrange $argv 5 end]

set_thread_count $threads

# Units named here are built apart with the ports of the text, so that the estimate reports the
# latest paths and the area of each one.
if {[llength $units] > 0} {
  set_keep_hierarchy -ports $units
}

# LIBRARIES
# Macro libraries come last because the first library sets the time unit.
foreach library $libraries {
  read_liberty $library
}

# DESIGN
set files {}
set defines {}
set includes {}
for {set i 0} {$i < [llength $sources]} {incr i} {
  set word [lindex $sources $i]
  if {$word eq "-f"} {
    incr i
    set list_file [open [lindex $sources $i]]
    foreach line [split [read $list_file] "\n"] {
      set line [string trim $line]
      if {$line eq "" || [string match "//*" $line]} {
        continue
      } elseif {[string match "+define+*" $line]} {
        lappend defines [string range $line 8 end]
      } elseif {[string match "+incdir+*" $line]} {
        lappend includes [string range $line 8 end]
      } elseif {[string match "-f *" $line]} {
        set sub_file [open [string trim [string range $line 3 end]]]
        foreach sub_line [split [read $sub_file] "\n"] {
          set sub_line [string trim $sub_line]
          if {[string match "+incdir+*" $sub_line]} {
            lappend includes [string range $sub_line 8 end]
          } elseif {$sub_line ne "" && ![string match "//*" $sub_line]} {
            lappend files $sub_line
          }
        }
        close $sub_file
      } else {
        lappend files $line
      }
    }
    close $list_file
  } else {
    lappend files $word
  }
}

set read_options [list -top pmd_top -define PMD_MACROS=1]
foreach define $defines {
  lappend read_options -define $define
}
foreach include $includes {
  lappend read_options -include $include
}
read_rtl {*}$read_options {*}$files

# Registers keep their polarity so that the netlist can be proved against the RTL.
set_design_rules -same_polarity
read_sdc $sdc_file

# SYNTHESIS
synthesize -effort high -goal balanced -stages $out_dir/stages

# REPORTS
# The estimate of the layout decides timing. report_checks times unbuffered nets by fan-out alone
# and is left out for that reason.
write_verilog $out_dir/pmd_top.v
report_results
report_cell_usage
report_memories
report_estimate -path_count 4
