# Synthesis and timing of admission alone at the slow corner, for its deciding stage:
#   make -f syn/adm_timing.mk [ADM_BUILD_F=rtl/ltm_two_lane.f]
# Netlist and reports go to build/synth_admission. It fails on negative setup slack.

include tools/flow.mk
include tools/synth.mk

ADM_BUILD_F ?= rtl/ltm_full.f
ADM_SYNTH_DIR ?= build/synth_admission

.PHONY: adm-timing
adm-timing:
	rm -rf $(ADM_SYNTH_DIR)
	mkdir -p $(ADM_SYNTH_DIR)
	grep -hv 'ltm_top.sv' $(ADM_BUILD_F) | sed 's#^-f rtl/ltm_full.f#-f $(ADM_SYNTH_DIR)/full.f#' \
	  > $(ADM_SYNTH_DIR)/admission.f
	grep -hv 'ltm_top.sv' rtl/ltm_full.f > $(ADM_SYNTH_DIR)/full.f
	$(call synth_run,$(ADM_SYNTH_DIR)/admission.f,ltm_admission,syn/ltm_admission.sdc,$(ADM_SYNTH_DIR))
	$(call synth_summary,$(ADM_SYNTH_DIR))
