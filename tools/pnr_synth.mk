# gatesyn inside the flow's make, so that it reads the flow's variables

GATESYN ?= gatesyn

# The reference of the RTL as it is, beside a netlist and stages that stay
define ltm_reference
	rm -rf $(LTM_SYNTH_DIR)/ref $(LTM_SYNTH_DIR)/ref.v $(LTM_SYNTH_DIR)/ref.v.* $(LTM_SYNTH_DIR)/ref.log
	env -u SYNTH_NETLIST_FILES RESULTS_DIR=$(LTM_SYNTH_DIR)/ref REPORTS_DIR=$(LTM_SYNTH_DIR)/ref \
	  $(GATESYN) --orfs -ref $(LTM_SYNTH_DIR)/ref.v > $(LTM_SYNTH_DIR)/ref.log 2>&1 \
	  || { tail -20 $(LTM_SYNTH_DIR)/ref.log; exit 1; }
endef

.PHONY: ltm-netlist ltm-reference
ltm-netlist:
	rm -rf $(LTM_SYNTH_DIR)
	mkdir -p $(LTM_SYNTH_DIR)
	env -u SYNTH_NETLIST_FILES RESULTS_DIR=$(LTM_SYNTH_DIR) REPORTS_DIR=$(LTM_SYNTH_DIR) \
	  SYNTH_GATESYN_STAGES=$(LTM_SYNTH_DIR)/stages \
	  $(GATESYN) --orfs -o $(LTM_SYNTH_DIR)/$(DESIGN_NAME).v > $(LTM_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -20 $(LTM_SYNTH_DIR)/synth.log; exit 1; }
	$(ltm_reference)

ltm-reference:
	test -f $(LTM_SYNTH_DIR)/$(DESIGN_NAME).v
	$(ltm_reference)
