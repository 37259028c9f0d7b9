# Mutants: each row of the table runs its test (a unit testbench, or a top-level test module or
# one case of it) in a copy of the tree under $(MUTANT_BUILD), after the unmutated test has
# passed in a copy of its own

MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANT_BUILD    = $(BUILD)/mutants
MUTANT_TIMEOUT ?= 900
MUTANT_SOURCE  ?= .
MUTANT_RUN      = python3 dv/mutants/run.py --table $(MUTANT_TABLE) --build $(MUTANT_BUILD) \
  --source $(MUTANT_SOURCE) --seed $(SEED) --timeout $(MUTANT_TIMEOUT) --venv $(VENV)

MUTANT_ROWS  := $(shell python3 dv/mutants/run.py --table $(MUTANT_TABLE) --list)
# Rows that run a whole admission or register block testbench go first, as they take longest
MUTANT_LONG  := $(filter %:admission %:csr,$(MUTANT_ROWS))
MUTANT_IDS   := $(foreach row,$(MUTANT_LONG) $(filter-out $(MUTANT_LONG),$(MUTANT_ROWS)), \
  $(firstword $(subst :, ,$(row))))

.PHONY: mutants mutant-proofs
mutants: $(addprefix mutant-,$(MUTANT_IDS))

# Survivors with an equivalence proof, each proof up to an hour, outside CI
MUTANT_PROVED := $(basename $(notdir $(wildcard dv/mutants/M*.eqy)))
mutant-proofs:
	mkdir -p $(RESULTS)
	$(MUTANT_RUN) --proofs --results $(RESULTS) $(MUTANT_PROVED)

# A failed reference is recorded in its folder and fails every row of its test
mutant-reference-%: venv
	-$(MUTANT_RUN) --reference $*

mutant-%:
	mkdir -p $(RESULTS)
	$(MUTANT_RUN) --results $(RESULTS) $*

# Each row waits for the reference run of its own test
$(foreach row,$(MUTANT_ROWS),$(eval mutant-$(subst :,: mutant-reference-,$(row))))
