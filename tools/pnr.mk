# Layout of the reduced build: gatesyn and laypnr under the stock flow, then eqcheck and Poppy
# on the routed netlist, included by the Makefile

LAYPNR  ?= laypnr
EQCHECK ?= eqcheck
PNR_CORES ?= 4

# The flow's make with laypnr in place of openroad: $(call pnr_flow,CONFIG,WORKDIR,WORDS)
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  WORK_HOME=$(abspath $(2)) NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(shell command -v $(LAYPNR)) \
  PNR_TOOL=laypnr $(3)

# Netlist, equivalence reference and inner stages from the flow's variables, in DIR:
# $(call pnr_synth,CONFIG,WORKDIR,DIR)
pnr_synth = $(call pnr_flow,$(1),$(2),-f $(abspath tools/pnr_synth.mk) LTM_SYNTH_DIR=$(abspath $(3)) ltm-netlist)

# The equivalence reference alone, from the RTL as it is now, for a netlist of an earlier run:
# $(call pnr_reference,CONFIG,WORKDIR,DIR)
pnr_reference = $(call pnr_flow,$(1),$(2),-f $(abspath tools/pnr_synth.mk) LTM_SYNTH_DIR=$(abspath $(3)) ltm-reference)

# Place and route of that netlist: $(call pnr_layout,CONFIG,WORKDIR,NETLIST)
pnr_layout = $(call pnr_flow,$(1),$(2),SYNTH_NETLIST_FILES=$(abspath $(3)))

# Routed netlist against the reference: $(call pnr_eqcheck,DIR,REFERENCE,NETLIST,STAGES)
pnr_eqcheck = EQCHECK=$(EQCHECK) NUM_CORES=$(PNR_CORES) tools/eqcheck.sh $(1) $(2) $(3) $(4)

# Gate-level simulation of a netlist from X, with the platform's cell models and no timing
ASAP7_VERILOG := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(ASAP7_VERILOG)/*RVT*.v) $(ASAP7_VERILOG)/empty.v
gls_sources = $(1) $(GLS_CELL_MODELS) $(MACRO_MODELS) -nospecify

# The netlist built for two states with cocotb's harness, for tests too long for four states:
# $(call gls_build,NETLIST,DIR)
gls_build = COCOTB_LIB=$$($(PYTHON) -m cocotb_tools.config --lib-dir) && \
  $(POPPY) verilate -cc --exe -Mdir $(2) --top-module $(TOP) --vpi --public-flat-rw --prefix Vtop -o Vtop \
  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
  -LDFLAGS "-Wl,-rpath,$$COCOTB_LIB -L$$COCOTB_LIB -lcocotbvpi_verilator" $(1) $(GLS_CELL_MODELS) $(MACRO_MODELS) \
  $$($(PYTHON) -m cocotb_tools.config --share)/lib/verilator/verilator.cpp && \
  $(MAKE) -C $(2) -f Vtop.mk

# One run from a random start state of every flop and RAM: $(call gls_run,SEED)
gls_run = ./Vtop +verilator+rand+reset+2 +verilator+seed+$(1)
