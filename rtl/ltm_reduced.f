+define+LTM_REDUCED
-f rtl/ltm_full.f
