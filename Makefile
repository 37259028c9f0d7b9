# Ludza-TM: lint, test, elab and model

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk

BUILD   ?= build
SEED    ?= 1
VENV    := $(BUILD)/venv
PYTHON  := $(abspath $(VENV))/bin/python
RESULTS := $(BUILD)/results

FULL_F    := rtl/ltm_full.f
REDUCED_F := rtl/ltm_reduced.f
TWO_LANE_F         := rtl/ltm_two_lane.f
TWO_LANE_REDUCED_F := rtl/ltm_two_lane_reduced.f
SIM_F     := dv/sim.f
TOP       := ltm_top

UNITS     := $(notdir $(wildcard dv/unit/*))
# Modules test_tl_* are the two-lane build's top-level tests, the others the one-lane build's
# Each list starts with its longest modules, so that a parallel run starts them first
TL_LONG   := test_tl_multicast test_tl_incast test_tl_maintenance test_tl_random test_tl_lane_rule
TOP_LONG  := test_incast_partition test_sched_full_port test_multicast_admission test_maint_release \
  test_partition_fill test_counters test_multicast_ids test_multicast_fifo test_random_traffic
TL_ALL    := $(basename $(notdir $(wildcard dv/top/test_tl_*.py)))
TOP_ALL   := $(filter-out $(TL_ALL),$(basename $(notdir $(wildcard dv/top/test_*.py))))
TL_TESTS  := $(filter $(TL_LONG),$(TL_ALL)) $(filter-out $(TL_LONG),$(TL_ALL))
TOP_TESTS := $(filter $(TOP_LONG),$(TOP_ALL)) $(filter-out $(TOP_LONG),$(TOP_ALL))

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) dv/lint_waivers.vlt
# The package holds the sizes and helpers of both the one-lane and the two-lane build, and each
# build uses only its own
SLANG_LINT := slang --top $(TOP) -Weverything -Werror -Wno-unused-package-parameter \
  -Wno-unused-package-subroutine

.PHONY: all check lint test elab model venv clean unit unit-reduced top-tests coverage unit-tl top-tl
all: check

venv: $(VENV)/.done
$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q -r dv/requirements.txt
	touch $@

# The four shipped builds and their file lists
BUILDS := full reduced two_lane two_lane_reduced
BUILD_F.full             = $(FULL_F)
BUILD_F.reduced          = $(REDUCED_F)
BUILD_F.two_lane         = $(TWO_LANE_F)
BUILD_F.two_lane_reduced = $(TWO_LANE_REDUCED_F)
CI_BUILDS := $(BUILDS)

# Lint: each shipped build with both front ends
lint: $(addprefix lint-,$(CI_BUILDS))
lint-%:
	mkdir -p $(RESULTS)
	$(VERILATOR_LINT) -f $(BUILD_F.$*) -f $(SIM_F) && echo pass > $(RESULTS)/lint.verilator.$*.status || echo fail > $(RESULTS)/lint.verilator.$*.status
	$(SLANG_LINT) -f $(BUILD_F.$*) -f $(SIM_F) && echo pass > $(RESULTS)/lint.slang.$*.status || echo fail > $(RESULTS)/lint.slang.$*.status

# Elab: synthesis front end over the whole design, each build
elab: $(addprefix elab-,$(CI_BUILDS))
elab-%:
	mkdir -p $(RESULTS)
	$(call elab_check,-f $(BUILD_F.$*),$(TOP),$(BUILD)/elab.$*.log) && echo pass > $(RESULTS)/elab.$*.status || echo fail > $(RESULTS)/elab.$*.status

# Synthesis of the full build at the slow corner, netlist and reports in $(BUILD)/synth.
# It fails on negative setup slack.
SYNTH_DIR := $(BUILD)/synth

.PHONY: synth
synth:
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	@echo "synth: $(FULL_F) at the slow corner, log in $(SYNTH_DIR)/synth.log"
	@$(call synth_run,$(FULL_F),$(TOP),syn/ltm_top.sdc,$(SYNTH_DIR))
	@$(call synth_summary,$(SYNTH_DIR))

# The same for the full two-lane build
SYNTH_TL_DIR := $(BUILD)/synth-two_lane

.PHONY: synth-two_lane
synth-two_lane:
	rm -rf $(SYNTH_TL_DIR)
	mkdir -p $(SYNTH_TL_DIR)
	@echo "synth: $(TWO_LANE_F) at the slow corner, log in $(SYNTH_TL_DIR)/synth.log"
	@$(call synth_run,$(TWO_LANE_F),$(TOP),syn/ltm_top.sdc,$(SYNTH_TL_DIR))
	@$(call synth_summary,$(SYNTH_TL_DIR))

# Layout of a reduced build under the stock flow, outside CI. PNR_BUILD picks the build, the
# one-lane reduced build (pnr/config.mk, in $(BUILD)/pnr) or two_lane_reduced
# (pnr/config_two_lane.mk, in $(BUILD)/pnr-two_lane), and each target NAME-two_lane below runs
# NAME on the second. A layout fails on an unrouted net, a router DRC violation, or negative
# setup or hold slack (worst or total) at either corner.
PNR_BUILD ?= reduced
PNR_CONFIG.reduced           := pnr/config.mk
PNR_CONFIG.two_lane_reduced  := pnr/config_two_lane.mk
PNR_FOLDER.reduced           := pnr
PNR_FOLDER.two_lane_reduced  := pnr-two_lane
GLS_FOLDER.reduced           := gls
GLS_FOLDER.two_lane_reduced  := gls-two_lane
PNR_DEFINES.reduced          := +define+LTM_REDUCED
PNR_DEFINES.two_lane_reduced := +define+LTM_TWO_LANE +define+LTM_REDUCED
GLS_TEST.reduced             := test_throughput
GLS_TEST.two_lane_reduced    := test_tl_throughput
ifeq ($(PNR_CONFIG.$(PNR_BUILD)),)
$(error PNR_BUILD must be reduced or two_lane_reduced)
endif

PNR_CONFIG  := $(PNR_CONFIG.$(PNR_BUILD))
PNR_DIR     := $(BUILD)/$(PNR_FOLDER.$(PNR_BUILD))
PNR_NETLIST := $(PNR_DIR)/synth/$(TOP).v
PNR_REPORTS := $(PNR_DIR)/reports/asap7/ltm_$(PNR_BUILD)/base
PNR_LOGS    := $(PNR_DIR)/logs/asap7/ltm_$(PNR_BUILD)/base
PNR_RESULTS := $(PNR_DIR)/results/asap7/ltm_$(PNR_BUILD)/base

.PHONY: pnr pnr-synth pnr-layout pnr-summary eqcheck eqcheck-ref
pnr: pnr-synth
	$(MAKE) pnr-layout
	$(MAKE) pnr-summary

pnr-synth:
	mkdir -p $(PNR_DIR)
	@echo "pnr: synthesis of $(BUILD_F.$(PNR_BUILD)), log in $(PNR_DIR)/synth/synth.log"
	@start=$$(date +%s) && $(call pnr_synth,$(PNR_CONFIG),$(PNR_DIR),$(PNR_DIR)/synth) && \
	  echo "synthesis $$(( $$(date +%s) - start )) s" > $(PNR_DIR)/synth/elapsed.txt

pnr-layout:
	rm -rf $(PNR_DIR)/logs $(PNR_DIR)/reports $(PNR_DIR)/results $(PNR_DIR)/objects
	@echo "pnr: layout, log in $(PNR_DIR)/flow.log"
	@$(call pnr_layout,$(PNR_CONFIG),$(PNR_DIR),$(PNR_NETLIST)) > $(PNR_DIR)/flow.log 2>&1 || { tail -30 $(PNR_DIR)/flow.log; exit 1; }

pnr-summary:
	@cat $(PNR_DIR)/synth/elapsed.txt
	python3 pnr/summary.py $(PNR_REPORTS) $(PNR_LOGS)

# Routed netlist against the RTL of the reduced build. EQ_NETLIST names another netlist of
# the same synthesis run, for example one written from an earlier step of the layout.
# eqcheck-ref writes the reference again from the RTL as it is now and leaves the netlist,
# so that a layout of earlier RTL can be proved against later RTL without a new layout.
EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v

eqcheck:
	$(call pnr_eqcheck,$(PNR_DIR)/eqcheck,$(PNR_DIR)/synth/ref.v,$(EQ_NETLIST),$(PNR_DIR)/synth/stages) $(SYNTH_LIBS)

eqcheck-ref:
	@echo "eqcheck-ref: reference of $(BUILD_F.$(PNR_BUILD)) as it is now, log in $(PNR_DIR)/synth/ref.log"
	@$(call pnr_reference,$(PNR_CONFIG),$(PNR_DIR),$(PNR_DIR)/synth)

# Top-level test and reset from X on the netlist of the reduced build, outside CI: the routed
# one once the layout has written it, else the synthesized one. The top-level test runs on
# the netlist built for two states with a random start state, and the reset check in four
# states from X.
GLS_TEST    ?= $(GLS_TEST.$(PNR_BUILD))
GLS_DIR     := $(BUILD)/$(GLS_FOLDER.$(PNR_BUILD))
GLS_RESULTS := $(GLS_DIR)/results
GLS_NETLIST ?= $(firstword $(wildcard $(PNR_RESULTS)/6_final.v) $(PNR_NETLIST))

.PHONY: gls gls-reset
$(GLS_DIR)/vl/Vtop: $(VENV)/.done $(GLS_NETLIST)
	rm -rf $(GLS_DIR)/vl
	mkdir -p $(GLS_DIR)/vl
	@echo "gls: $(GLS_NETLIST)"
	$(call gls_build,$(GLS_NETLIST),$(GLS_DIR)/vl) > $(GLS_DIR)/build.log 2>&1

gls: $(GLS_DIR)/vl/Vtop
	mkdir -p $(GLS_RESULTS)
	rm -f $(GLS_RESULTS)/gls.$(GLS_TEST).xml
	cd $(GLS_DIR)/vl && COCOTB_TEST_MODULES=$(GLS_TEST) COCOTB_RESULTS_FILE=$(abspath $(GLS_RESULTS))/gls.$(GLS_TEST).xml \
	  PYTHONPATH=$(abspath dv/top) $(COCOTB_ENV) $(call gls_run,$(SEED)) > $(GLS_TEST).log 2>&1 || true
	$(PYTHON) dv/top/sim_errors.py $(GLS_DIR)/vl/$(GLS_TEST).log $(GLS_RESULTS)/gls.$(GLS_TEST).xml
	python3 dv/summary.py $(GLS_RESULTS) /dev/null gls.$(GLS_TEST)

gls-reset:
	mkdir -p $(GLS_DIR)
	@echo "gls-reset: $(GLS_NETLIST)"
	$(call sv_sim,$(PNR_DEFINES.$(PNR_BUILD)) rtl/ltm_pkg.sv dv/gls/tb_gls_reset.sv $(call gls_sources,$(GLS_NETLIST)),tb_gls_reset,$(SEED),$(GLS_DIR)/reset.log) \
	  || { tail -5 $(GLS_DIR)/reset.log; exit 1; }
	tail -1 $(GLS_DIR)/reset.log

# The same targets on the reduced two-lane build, in its own folders
PNR_TWO_LANE := pnr pnr-synth pnr-layout pnr-summary eqcheck eqcheck-ref gls gls-reset
.PHONY: $(addsuffix -two_lane,$(PNR_TWO_LANE))
$(addsuffix -two_lane,$(PNR_TWO_LANE)):
	$(MAKE) $(@:-two_lane=) PNR_BUILD=two_lane_reduced

# Unit testbenches: dv/unit/NAME/tb.f with top module tb_NAME
unit: $(addprefix unit-,$(UNITS))
unit-%:
	mkdir -p $(RESULTS) $(BUILD)/unit
	$(call sv_sim,-f $(FULL_F) -f $(SIM_F) -f dv/unit/$*/tb.f,tb_$*,$(SEED),$(BUILD)/unit/$*.log) \
	  && echo pass > $(RESULTS)/unit.$*.status || echo fail > $(RESULTS)/unit.$*.status

# The same unit testbenches on the reduced build, the one that is laid out
unit-reduced: $(addprefix unit-reduced-,$(UNITS))
unit-reduced-%:
	mkdir -p $(RESULTS) $(BUILD)/unit
	$(call sv_sim,-f $(REDUCED_F) -f $(SIM_F) -f dv/unit/$*/tb.f,tb_$*,$(SEED),$(BUILD)/unit/$*.reduced.log) \
	  && echo pass > $(RESULTS)/unit-reduced.$*.status || echo fail > $(RESULTS)/unit-reduced.$*.status

# The unit testbenches that have two-lane cases, on the full two-lane build
TL_UNITS := admission cell_pool queue_link mc_replicator port_calendar scheduler csr pfc_gen watchdog
unit-tl: $(addprefix unit-tl-,$(TL_UNITS))
unit-tl-%:
	mkdir -p $(RESULTS) $(BUILD)/unit
	$(call sv_sim,-f $(TWO_LANE_F) -f $(SIM_F) -f dv/unit/$*/tb.f,tb_$*,$(SEED),$(BUILD)/unit/$*.two_lane.log) \
	  && echo pass > $(RESULTS)/unit-tl.$*.status || echo fail > $(RESULTS)/unit-tl.$*.status

# Admission runs cocotb against its own model, from a random start state of its flops.
# These rules take the place of the pattern rules for this unit.
ADM_TB = -f dv/unit/admission/tb.f $(call random_state,$(SEED),ltm_admission)
ADM_ENV = COCOTB_TEST_MODULES=test_admission PYTHONPATH=dv/unit/admission:dv/top \
  COCOTB_TOPLEVEL=tb_admission COCOTB_RANDOM_SEED=$(SEED) PYGPI_PYTHON_BIN=$(PYTHON) \
  GPI_USERS="$$($(PYTHON) -m cocotb_tools.config --libpython);$$($(PYTHON) -m cocotb_tools.config --pygpi-entry-point)"

unit-admission: venv
	mkdir -p $(RESULTS) $(BUILD)/unit
	rm -f $(RESULTS)/unit.admission.xml
	COCOTB_RESULTS_FILE=$(RESULTS)/unit.admission.xml $(ADM_ENV) \
	  $(call cocotb_sim,-f $(FULL_F) -f $(SIM_F) $(ADM_TB),tb_admission,$(BUILD)/unit/admission.log) || true
	$(PYTHON) dv/top/sim_errors.py $(BUILD)/unit/admission.log $(RESULTS)/unit.admission.xml
	$(PYTHON) dv/unit/admission/status.py $(RESULTS)/unit.admission.xml $(RESULTS)/unit.admission.status

unit-reduced-admission: venv
	mkdir -p $(RESULTS) $(BUILD)/unit
	rm -f $(RESULTS)/unit-reduced.admission.xml
	COCOTB_RESULTS_FILE=$(RESULTS)/unit-reduced.admission.xml $(ADM_ENV) \
	  $(call cocotb_sim,-f $(REDUCED_F) -f $(SIM_F) $(ADM_TB),tb_admission,$(BUILD)/unit/admission.reduced.log) || true
	$(PYTHON) dv/top/sim_errors.py $(BUILD)/unit/admission.reduced.log $(RESULTS)/unit-reduced.admission.xml
	$(PYTHON) dv/unit/admission/status.py $(RESULTS)/unit-reduced.admission.xml $(RESULTS)/unit-reduced.admission.status

unit-tl-admission: venv
	mkdir -p $(RESULTS) $(BUILD)/unit
	rm -f $(RESULTS)/unit-tl.admission.xml
	COCOTB_RESULTS_FILE=$(RESULTS)/unit-tl.admission.xml \
	  $(subst COCOTB_TEST_MODULES=test_admission,COCOTB_TEST_MODULES=test_admission_two_lane,$(ADM_ENV)) \
	  $(call cocotb_sim,-f $(TWO_LANE_F) -f $(SIM_F) $(ADM_TB),tb_admission,$(BUILD)/unit/admission.two_lane.log) || true
	$(PYTHON) dv/top/sim_errors.py $(BUILD)/unit/admission.two_lane.log $(RESULTS)/unit-tl.admission.xml
	$(PYTHON) dv/unit/admission/status.py $(RESULTS)/unit-tl.admission.xml $(RESULTS)/unit-tl.admission.status

# The same admission testbench under Verilator (outside CI), with VL_COVERAGE as for the
# top-level tests
ADM_VL_BUILD ?= $(BUILD)/unit-verilator/admission
unit-vl-admission: venv
	mkdir -p $(ADM_VL_BUILD) $(RESULTS)
	verilator -cc --exe -Mdir $(ADM_VL_BUILD) --top-module tb_admission $(VL_FLAGS) \
	  -LDFLAGS "-Wl,-rpath,$$($(PYTHON) -m cocotb_tools.config --lib-dir) -L$$($(PYTHON) -m cocotb_tools.config --lib-dir) -lcocotbvpi_verilator" \
	  -f $(FULL_F) -f $(SIM_F) -f dv/unit/admission/tb.f \
	  $$($(PYTHON) -m cocotb_tools.config --share)/lib/verilator/verilator.cpp > $(ADM_VL_BUILD)/build.log 2>&1
	$(MAKE) -C $(ADM_VL_BUILD) -f Vtop.mk >> $(ADM_VL_BUILD)/build.log 2>&1
	rm -f $(RESULTS)/unit-vl.admission.xml
	cd $(ADM_VL_BUILD) && COCOTB_RESULTS_FILE=$(abspath $(RESULTS))/unit-vl.admission.xml \
	  $(subst dv/,$(abspath dv)/,$(ADM_ENV)) ./Vtop +verilator+coverage+file+admission.dat > admission.log 2>&1 || true
	$(PYTHON) dv/top/sim_errors.py $(ADM_VL_BUILD)/admission.log $(RESULTS)/unit-vl.admission.xml
	$(PYTHON) dv/unit/admission/status.py $(RESULTS)/unit-vl.admission.xml $(RESULTS)/unit-vl.admission.status

# Top-level cocotb tests, one simulator run per test module.
# TOP_SIM_OPTS_<module> adds simulator options for one module, for example a random start state.
TOP_SIM_OPTS_test_reset = $(call random_state,$(SEED),$(TOP))

# A failed assertion reaches only the simulator log, so sim_errors.py marks the test that
# was running as failed.
COCOTB_ENV = COCOTB_TOPLEVEL=$(TOP) COCOTB_RANDOM_SEED=$(SEED) PYGPI_PYTHON_BIN=$(PYTHON) \
  GPI_USERS="$$($(PYTHON) -m cocotb_tools.config --libpython);$$($(PYTHON) -m cocotb_tools.config --pygpi-entry-point)"

# Two-lane top-level tests on the simulator, full two-lane build
top-tl: $(addprefix top-tl-,$(TL_TESTS))
top-tl-%: venv
	mkdir -p $(RESULTS) $(BUILD)/top-tl
	rm -f $(RESULTS)/top-tl.$*.xml
	COCOTB_TEST_MODULES=$* COCOTB_RESULTS_FILE=$(RESULTS)/top-tl.$*.xml PYTHONPATH=dv/top $(COCOTB_ENV) \
	  $(call cocotb_sim,-f $(TWO_LANE_F) -f $(SIM_F) -f dv/top/tb.f $(TOP_SIM_OPTS_$*),$(TOP),$(BUILD)/top-tl/$*.log) || true
	$(PYTHON) dv/top/sim_errors.py $(BUILD)/top-tl/$*.log $(RESULTS)/top-tl.$*.xml

# Outside CI: the two-lane unit cases and top-level tests on the reduced two-lane build, with
# their own logs and results folder so that CI's results stay as they are. Two modules cannot
# fit 2,048 cells and are left out. The 1 km case of test_tl_incast needs 2,520 cells of
# headroom, and test_tl_ecn holds 1,240 packets in one paused queue, over the reset
# INGRESS_POOL of 1,102 cells.
TL_EXTRA_RESULTS := $(BUILD)/results-tl-extra
TL_EXTRA_TESTS   := $(filter-out test_tl_incast test_tl_ecn,$(TL_TESTS))
TL_EXTRA_CHECKS  := $(addprefix unit-tl-reduced.,$(TL_UNITS)) \
  $(addprefix top-tl-reduced.,$(TL_EXTRA_TESTS))

.PHONY: check-tl-extra unit-tl-reduced top-tl-reduced
check-tl-extra:
	rm -rf $(TL_EXTRA_RESULTS)
	-$(MAKE) -k unit-tl-reduced top-tl-reduced
	python3 dv/summary.py $(TL_EXTRA_RESULTS) doc/known_issues.rst $(TL_EXTRA_CHECKS)

unit-tl-reduced: $(addprefix unit-tl-reduced-,$(TL_UNITS))
unit-tl-reduced-%:
	mkdir -p $(TL_EXTRA_RESULTS) $(BUILD)/unit
	$(call sv_sim,-f $(TWO_LANE_REDUCED_F) -f $(SIM_F) -f dv/unit/$*/tb.f,tb_$*,$(SEED),$(BUILD)/unit/$*.two_lane_reduced.log) \
	  && echo pass > $(TL_EXTRA_RESULTS)/unit-tl-reduced.$*.status \
	  || echo fail > $(TL_EXTRA_RESULTS)/unit-tl-reduced.$*.status

unit-tl-reduced-admission: venv
	mkdir -p $(TL_EXTRA_RESULTS) $(BUILD)/unit
	rm -f $(TL_EXTRA_RESULTS)/unit-tl-reduced.admission.xml
	COCOTB_RESULTS_FILE=$(TL_EXTRA_RESULTS)/unit-tl-reduced.admission.xml \
	  $(subst COCOTB_TEST_MODULES=test_admission,COCOTB_TEST_MODULES=test_admission_two_lane,$(ADM_ENV)) \
	  $(call cocotb_sim,-f $(TWO_LANE_REDUCED_F) -f $(SIM_F) $(ADM_TB),tb_admission,$(BUILD)/unit/admission.two_lane_reduced.log) || true
	$(PYTHON) dv/top/sim_errors.py $(BUILD)/unit/admission.two_lane_reduced.log $(TL_EXTRA_RESULTS)/unit-tl-reduced.admission.xml
	$(PYTHON) dv/unit/admission/status.py $(TL_EXTRA_RESULTS)/unit-tl-reduced.admission.xml \
	  $(TL_EXTRA_RESULTS)/unit-tl-reduced.admission.status

top-tl-reduced: $(addprefix top-tl-reduced-,$(TL_EXTRA_TESTS))
top-tl-reduced-%: venv
	mkdir -p $(TL_EXTRA_RESULTS) $(BUILD)/top-tl-reduced
	rm -f $(TL_EXTRA_RESULTS)/top-tl-reduced.$*.xml
	COCOTB_TEST_MODULES=$* COCOTB_RESULTS_FILE=$(TL_EXTRA_RESULTS)/top-tl-reduced.$*.xml PYTHONPATH=dv/top $(COCOTB_ENV) \
	  $(call cocotb_sim,-f $(TWO_LANE_REDUCED_F) -f $(SIM_F) -f dv/top/tb.f $(TOP_SIM_OPTS_$*),$(TOP),$(BUILD)/top-tl-reduced/$*.log) || true
	$(PYTHON) dv/top/sim_errors.py $(BUILD)/top-tl-reduced/$*.log $(TL_EXTRA_RESULTS)/top-tl-reduced.$*.xml

top-tests: $(addprefix top-,$(TOP_TESTS))
top-%: venv
	mkdir -p $(RESULTS) $(BUILD)/top
	rm -f $(RESULTS)/top.$*.xml
	COCOTB_TEST_MODULES=$* COCOTB_RESULTS_FILE=$(RESULTS)/top.$*.xml PYTHONPATH=dv/top $(COCOTB_ENV) \
	  $(call cocotb_sim,-f $(FULL_F) -f $(SIM_F) -f dv/top/tb.f $(TOP_SIM_OPTS_$*),$(TOP),$(BUILD)/top/$*.log) || true
	$(PYTHON) dv/top/sim_errors.py $(BUILD)/top/$*.log $(RESULTS)/top.$*.xml

# The same tests under Verilator, built with line, branch and user coverage, one data file
# per test module in the build folder. VL_COVERAGE= builds a model without it.
VL_BUILD    ?= $(BUILD)/top-verilator
VL_COVERAGE ?= --coverage-line --coverage-user
VL_FLAGS    := --vpi --public-flat-rw --prefix Vtop -o Vtop --assert --timescale 1ns/1ps \
  -Wno-fatal -Wno-lint -Wno-style $(VL_COVERAGE)

VL_SOURCES  := $(filter %.sv,$(shell cat $(FULL_F) $(SIM_F) dv/top/tb.f))

# The top-level tests reach only the top's ports, so the top models make only the top public,
# and their C++ is compiled at -O1, which took about a fifth of the compile time of the
# default. Each model's compile takes VL_JOBS jobs of its own, so that it is not starved by
# the runs that a parallel make starts beside it.
VL_TOP_FLAGS := $(filter-out --public-flat-rw,$(VL_FLAGS)) --public-depth 1
VL_OPT       ?= OPT_FAST=-O1
VL_JOBS      ?= 4

# Top model of one build with cocotb's harness: $(call vl_top_model,FILELIST,DIR)
vl_top_model = verilator -cc --exe -Mdir $(2) --top-module $(TOP) $(VL_TOP_FLAGS) \
  -LDFLAGS "-Wl,-rpath,$$($(PYTHON) -m cocotb_tools.config --lib-dir) -L$$($(PYTHON) -m cocotb_tools.config --lib-dir) -lcocotbvpi_verilator" \
  -f $(1) -f $(SIM_F) -f dv/top/tb.f \
  $$($(PYTHON) -m cocotb_tools.config --share)/lib/verilator/verilator.cpp > $(2)/build.log 2>&1 && \
  $(MAKE) -j$(VL_JOBS) -C $(2) -f Vtop.mk $(VL_OPT) >> $(2)/build.log 2>&1

# Coverage gate of one build over its data files, status in RESULTS/NAME.status:
# $(call coverage_gate,DATA,DIR,EXCLUSIONS,NAME)
coverage_gate = mkdir -p $(RESULTS) $(2); rm -f $(RESULTS)/$(4).status $(2)/*; \
  verilator_coverage --write $(2)/ltm.dat $(1) \
  && verilator_coverage --write-info $(2)/ltm.info $(2)/ltm.dat \
  && python3 dv/coverage.py $(2)/ltm.info $(2)/ltm.dat $(3) \
  > $(2)/summary.txt; status=$$?; cat $(2)/summary.txt 2>/dev/null; \
  if [ $$status = 0 ]; then echo pass; else echo fail; fi > $(RESULTS)/$(4).status

$(VL_BUILD)/Vtop: $(VENV)/.done $(FULL_F) $(SIM_F) dv/top/tb.f $(VL_SOURCES)
	mkdir -p $(VL_BUILD)
	$(call vl_top_model,$(FULL_F),$(VL_BUILD))

.PHONY: top-verilator
top-verilator: $(addprefix top-vl-,$(TOP_TESTS))
top-vl-%: $(VL_BUILD)/Vtop
	mkdir -p $(RESULTS)
	rm -f $(RESULTS)/top-vl.$*.xml $(VL_BUILD)/$*.dat
	cd $(VL_BUILD) && COCOTB_TEST_MODULES=$* COCOTB_RESULTS_FILE=$(abspath $(RESULTS))/top-vl.$*.xml \
	  PYTHONPATH=$(abspath dv/top) $(COCOTB_ENV) ./Vtop +verilator+coverage+file+$*.dat > $*.log 2>&1 || true
	$(PYTHON) dv/top/sim_errors.py $(VL_BUILD)/$*.log $(RESULTS)/top-vl.$*.xml

# Coverage gate on the data of the Verilator runs: 90% of the RTL's lines and of its branches
# after the exclusions, each with its reason, and every cover point hit
COVERAGE := $(BUILD)/coverage
VL_DATA  := $(addprefix $(VL_BUILD)/,$(addsuffix .dat,$(TOP_TESTS)))

coverage: top-verilator top-verilator-tl
	@$(coverage_tl_gate)
	$(call coverage_gate,$(VL_DATA),$(COVERAGE),dv/coverage_exclusions.txt,coverage)
	test "$$(cat $(RESULTS)/coverage.status)" = pass
	test "$$(cat $(RESULTS)/coverage-tl.status)" = pass

# The two-lane modules under Verilator on a model of the full two-lane build, with their own
# data files and gate. The build time and each module's run time are written beside the
# model (build.time, MODULE.time) and listed by the gate.
VL_TL_BUILD    ?= $(BUILD)/top-verilator-tl
VL_TL_SOURCES  := $(filter %.sv,$(shell cat $(FULL_F) $(TWO_LANE_F) $(SIM_F) dv/top/tb.f))
COVERAGE_TL    := $(BUILD)/coverage-tl
VL_TL_DATA     := $(addprefix $(VL_TL_BUILD)/,$(addsuffix .dat,$(TL_TESTS)))
TL_EXCLUSIONS  := dv/coverage_exclusions_tl.txt

$(VL_TL_BUILD)/Vtop: $(VENV)/.done $(FULL_F) $(TWO_LANE_F) $(SIM_F) dv/top/tb.f $(VL_TL_SOURCES)
	mkdir -p $(VL_TL_BUILD)
	rm -f $(VL_TL_BUILD)/build.time
	start=$$(date +%s) && $(call vl_top_model,$(TWO_LANE_F),$(VL_TL_BUILD)) && \
	echo "model $$(( $$(date +%s) - start )) s" > $(VL_TL_BUILD)/build.time

.PHONY: top-verilator-tl coverage-tl
top-verilator-tl: $(addprefix top-vl-tl-,$(TL_TESTS))
top-vl-tl-%: $(VL_TL_BUILD)/Vtop
	mkdir -p $(RESULTS)
	rm -f $(RESULTS)/top-vl-tl.$*.xml $(VL_TL_BUILD)/$*.dat $(VL_TL_BUILD)/$*.time
	start=$$(date +%s); cd $(VL_TL_BUILD) && COCOTB_TEST_MODULES=$* COCOTB_RESULTS_FILE=$(abspath $(RESULTS))/top-vl-tl.$*.xml \
	  PYTHONPATH=$(abspath dv/top) $(COCOTB_ENV) ./Vtop +verilator+coverage+file+$*.dat > $*.log 2>&1; \
	  echo "$* $$(( $$(date +%s) - start )) s" > $*.time; true
	$(PYTHON) dv/top/sim_errors.py $(VL_TL_BUILD)/$*.log $(RESULTS)/top-vl-tl.$*.xml

# The gate of the two-lane build, as the one-lane gate with its own exclusions. A missing
# data file fails the merge.
coverage_tl_gate = $(call coverage_gate,$(VL_TL_DATA),$(COVERAGE_TL),$(TL_EXCLUSIONS),coverage-tl); \
  cat $(VL_TL_BUILD)/build.time $(addprefix $(VL_TL_BUILD)/,$(addsuffix .time,$(TL_TESTS))) 2>/dev/null

coverage-tl: top-verilator-tl
	@$(coverage_tl_gate)
	@echo "coverage-tl: $$(cat $(RESULTS)/coverage-tl.status)"
	test "$$(cat $(RESULTS)/coverage-tl.status)" = pass

include dv/mutants/mutants.mk
include formal/formal.mk

# CI runs every top-level module once, under Verilator with coverage and every bound
# assertion, and the reset modules again on the simulator, test_reset from a random start
# state. The simulator's runs of the other modules and the unit testbenches on the reduced
# build run outside CI with make test-extra.
CI_POPPY := top.test_reset top-tl.test_tl_reset
TESTS  := $(addprefix unit.,$(UNITS)) $(addprefix unit-tl.,$(TL_UNITS)) \
  $(addprefix top-vl.,$(TOP_TESTS)) $(addprefix top-vl-tl.,$(TL_TESTS)) $(CI_POPPY)
TEST_GOALS := top-verilator top-verilator-tl unit-tl unit $(subst .,-,$(CI_POPPY))
CHECKS := $(addprefix lint.verilator.,$(CI_BUILDS)) $(addprefix lint.slang.,$(CI_BUILDS)) \
  $(addprefix elab.,$(CI_BUILDS)) $(TESTS) coverage coverage-tl $(addprefix mutant.,$(MUTANT_IDS)) \
  $(FORMAL_CHECKS)
EXTRA_TESTS := $(addprefix unit-reduced.,$(UNITS)) $(addprefix top.,$(TOP_TESTS)) \
  $(addprefix top-tl.,$(TL_TESTS))

.PHONY: test-extra
test:
	rm -rf $(RESULTS)/unit.* $(RESULTS)/top.* $(RESULTS)/top-vl.* $(RESULTS)/unit-tl.* \
	  $(RESULTS)/top-tl.* $(RESULTS)/top-vl-tl.*
	-$(MAKE) -k $(TEST_GOALS)
	python3 dv/summary.py $(RESULTS) doc/known_issues.rst $(TESTS)

test-extra:
	rm -rf $(RESULTS)/unit-reduced.* $(RESULTS)/top.* $(RESULTS)/top-tl.*
	-$(MAKE) -k unit-reduced top-tests top-tl
	python3 dv/summary.py $(RESULTS) doc/known_issues.rst $(EXTRA_TESTS)

# Everything CI runs, one summary line at the end. The two Verilator models are listed first,
# since most of the run waits for them, and each list of modules and mutant rows starts with
# its longest. The summary lists the checks that ended last.
check:
	rm -rf $(RESULTS)
	mkdir -p $(RESULTS) && touch $(RESULTS)/start.mark
	-$(MAKE) -k $(VL_BUILD)/Vtop $(VL_TL_BUILD)/Vtop mutants formal $(TEST_GOALS) lint elab coverage
	python3 dv/summary.py $(RESULTS) doc/known_issues.rst $(CHECKS)

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
