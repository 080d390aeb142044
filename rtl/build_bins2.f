+define+PMD_BINS=2
-f rtl/pmd.f
