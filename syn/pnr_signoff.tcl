source [file join [file dirname [info script]] pnr_figures.tcl]

set figures_file $::env(REPORTS_DIR)/6_signoff.rpt
close [open $figures_file w]
write_corner_timing $figures_file
write_routing $figures_file
write_port_paths $figures_file
write_area $figures_file
