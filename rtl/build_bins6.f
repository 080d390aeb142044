+define+PMD_BINS=6
-f rtl/pmd.f
