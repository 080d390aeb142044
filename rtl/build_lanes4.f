+define+PMD_LANES=4
+define+PMD_BINS=3
+define+PMD_MAX_DEGREE=2
+define+PMD_PIXELS_MAX=256
-f rtl/pmd.f
