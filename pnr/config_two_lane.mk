# Layout of the reduced two-lane build (2,048 cells, two lanes) on ASAP7

include $(dir $(DESIGN_CONFIG))config.mk

export DESIGN_NICKNAME = ltm_two_lane_reduced
export VERILOG_DEFINES = -D LTM_TWO_LANE -D LTM_REDUCED

# The 231 macros stand in fifteen columns, up to 175 um deep on each side of a 568 um core. At
# 50% the core would be 532 um wide, and the cells would have 130,000 um2 between and
# beside the columns for their 77,000 um2, more than placement density 0.55 allows.
export CORE_UTILIZATION = 44
