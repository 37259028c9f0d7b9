# Commands of the team's simulator and synthesis tool, included by the Makefile

POPPY ?= poppy
GATESYN ?= gatesyn

# SystemVerilog testbench: $(call sv_sim,SOURCES,TOP,SEED,LOG)
sv_sim = $(POPPY) sim $(1) --top $(2) --seed $(3) > $(4) 2>&1

# Random start state of one module's flops and memories: $(call random_state,SEED,MODULE)
random_state = --two-state=random:$(1) --two-state-module $(2)

# cocotb on the simulator: $(call cocotb_sim,SOURCES,TOP,LOG), environment set by the caller
COCOTB_VPI = $(shell $(PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus)
cocotb_sim = $(POPPY) sim $(1) --top $(2) --timescale 1ns/1ps -vpi $(COCOTB_VPI) > $(3) 2>&1

# Whole-design read by synthesis: no latch, loop, undriven or multiply driven net
MACRO_MODELS = $(wildcard dv/macros/*.sv)
elab_check = $(GATESYN) lint --top $(2) --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) $(1) > $(3) 2>&1
