script cut.ys
rename pmd_table_copy_units cleared
design -copy-from kept -as kept kept
miter -equiv -flatten -make_assert kept cleared miter
hierarchy -top miter
opt_merge
opt_clean
