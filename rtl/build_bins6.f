+define+PMD_BINS=6
+define+PMD_ROW_MAX=128
-f rtl/pmd.f
