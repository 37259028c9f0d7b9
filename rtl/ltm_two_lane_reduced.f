+define+LTM_TWO_LANE
+define+LTM_REDUCED
-f rtl/ltm_full.f
