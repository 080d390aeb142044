# ARGUMENTS
lassign $argv out_dir sdc_file libraries threads
set sources [lrange $argv 4 end]

set_thread_count $threads

# LIBRARIES
# Macro libraries come last because the first library sets the time unit.
foreach library $libraries {
  read_liberty $library
}

# DESIGN
set files {}
set defines {}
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
      } elseif {[string match "-f *" $line]} {
        set sub_file [open [string trim [string range $line 3 end]]]
        foreach sub_line [split [read $sub_file] "\n"] {
          set sub_line [string trim $sub_line]
          if {$sub_line ne "" && ![string match "//*" $sub_line]} {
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
read_rtl {*}$read_options {*}$files
read_sdc $sdc_file

# SYNTHESIS
synthesize -effort medium -goal balanced -stages $out_dir/stages

# REPORTS
write_verilog $out_dir/pmd_top.v
report_design_area
report_cell_usage
report_wns
report_checks -path_count 20
