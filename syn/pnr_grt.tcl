# The parasitics here are those of the global routes. The figures are written ahead of the
# detailed route so that a route that does not close still leaves them.
source [file join [file dirname [info script]] pnr_figures.tcl]

set figures_file $::env(REPORTS_DIR)/5_figures.rpt
close [open $figures_file w]
write_corner_timing $figures_file
write_area $figures_file
