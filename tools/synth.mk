# Synthesis with gatesyn for ASAP7 at the slow corner, included by the Makefile

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7_DIR)/lib/NLDM
ASAP7_LEF := $(ASAP7_DIR)/lef

# Slow corner cells first, then the RAM macros that rtl/common can place
SYNTH_CELL_LIBS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS := fakeram7_2048x39 fakeram7_256x34 fakeram7_128x64 fakeram7_256x256 \
  fakeregfile_128x64
SYNTH_LIBS := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,$(SYNTH_CELL_LIBS)) \
  $(addprefix $(ASAP7_LIB)/,$(addsuffix .lib,$(SYNTH_MACROS)))
SYNTH_LEFS := $(ASAP7_LEF)/asap7_tech_1x_201209.lef $(ASAP7_LEF)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(addprefix $(ASAP7_LEF)/,$(addsuffix .lef,$(SYNTH_MACROS)))

# The platform's own list of cells kept out of designs
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_THREADS ?= $(shell nproc)

# Netlist and reports of one build: $(call synth_run,FILELIST,TOP,SDC,OUTDIR)
synth_run = ls $(SYNTH_LIBS) $(SYNTH_LEFS) > /dev/null && \
  $(GATESYN) tools/synth.tcl $(2) $(1) $(3) $(4) $(SYNTH_THREADS) "$(SYNTH_LIBS)" "$(SYNTH_LEFS)" \
  "$(SYNTH_DONT_USE)" > $(4)/synth.log 2>&1 || { tail -20 $(4)/synth.log; exit 1; }

# One line of results, and a failure on negative setup slack: $(call synth_summary,OUTDIR)
synth_summary = awk '{ v[$$1] = $$2 } \
  END { if (!("worst_slack_ps" in v) || !("cells" in v)) { print "synth: no results"; exit 1 } \
  printf "synth: worst setup slack %s ps, total negative slack %s ps, %s cells\n", \
  v["worst_slack_ps"], v["total_negative_slack_ps"], v["cells"]; \
  if (v["worst_slack_ps"] + 0 < 0) { print "synth: setup timing not met"; exit 1 } }' $(1)/summary.txt
