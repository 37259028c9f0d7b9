+define+LTM_TWO_LANE
-f rtl/ltm_full.f
