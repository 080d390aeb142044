+define+PMD_LANES=16
+define+PMD_BINS=5
+define+PMD_MAX_DEGREE=4
+define+PMD_PIXELS_MAX=16384
+define+PMD_ROW_MAX=256
-f rtl/pmd.f
