# Murphi models, each checked with rumur (make model at the top)

MODEL_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
OUT       := $(abspath $(MODEL_DIR)/..)/build/model
MODELS    := $(basename $(notdir $(wildcard $(MODEL_DIR)/*.m)))

RUMUR        ?= rumur
MODEL_CFLAGS := -std=c11 -O2 -mcx16
TIME_LIMIT   ?= 300

ifeq ($(MODELS),)
$(error no Murphi models in $(MODEL_DIR))
endif

SOURCES  := $(MODELS:%=$(OUT)/%.c)
CHECKERS := $(MODELS:%=$(OUT)/%)

.PHONY: all tools $(MODELS)
all: $(MODELS)

tools:
	@command -v $(RUMUR) > /dev/null || { echo "rumur not found (Debian package rumur)"; exit 1; }

$(SOURCES): $(OUT)/%.c: $(MODEL_DIR)/%.m | tools
	@mkdir -p $(OUT)
	$(RUMUR) --output $@ $<

$(CHECKERS): $(OUT)/%: $(OUT)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A run that hits the time limit fails: cut the model down instead
$(MODELS): %: $(OUT)/%
	@echo "checking $*, log in $(OUT)/$*.log"
	@timeout $(TIME_LIMIT) $< > $(OUT)/$*.log 2>&1; status=$$?; \
	if [ $$status -eq 124 ]; then \
	  echo "$*: FAIL, not finished in $(TIME_LIMIT) s"; exit 1; \
	elif [ $$status -ne 0 ] || ! grep -q 'No error found' $(OUT)/$*.log; then \
	  sed -n '/error trace\|violated:/,/End of the error trace\|^=====/p' $(OUT)/$*.log \
	    | grep -v 'thread [0-9]*:\|constraints proved' | head -200; \
	  grep -A2 '^Status' $(OUT)/$*.log; \
	  echo "$*: FAIL"; exit 1; \
	else \
	  echo "$*: PASS, $$(grep -A2 'State Space Explored' $(OUT)/$*.log | tail -1 | sed 's/^[[:space:]]*//')"; \
	fi
