hierarchy -check -top pmd_table_copy_units
proc
flatten
opt_clean
opt_dff -nodffe -nosdff
dffunmap
opt_clean
expose -evert-dff t:$dff
opt_clean
# a register left uncut would start free in each build
select -assert-none t:$dff t:$adff t:$sdff t:$dffe t:$adffe t:$sdffe t:$dlatch t:$mem_v2
