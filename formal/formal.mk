# Formal proofs of the buffer core and admission, one result per proof: formal.<harness>.<task>
FORMAL_BUILD   := $(BUILD)/formal
FORMAL_PROOFS  := pool.conservation pool.progress maint.wait pool.maint_share queue.ordering \
  queue.occupancy deq.conservation deq.progress adm.fits repl.ids repl.order repl.release hold.emission \
  path.round_trip queue.state deq.order repl.ids_two
FORMAL_PROOFS  += pool.conservation_two queue.ordering_two path.round_trip_two
# Two-lane admission: lane 1's rule on the shared counts, and the lanes in lockstep
FORMAL_PROOFS  += adm_pair.pools adm_pair.groups adm_pair.queues adm_pair.ids adm_pair.ready adm_pair.order
# Two-lane pop order with every queue's stamps started from a free value, so pops cross the wrap
FORMAL_PROOFS  += queue.ordering_wrap
FORMAL_CHECKS  := $(addprefix formal.,$(FORMAL_PROOFS))
FORMAL_TIMEOUT ?= 900

.PHONY: formal formal-faults formal-cover
formal: $(addprefix formal-,$(FORMAL_PROOFS))

# A proof that fails, is undecided or runs out of time leaves fail
formal-%:
	mkdir -p $(RESULTS) $(FORMAL_BUILD)
	rm -f $(RESULTS)/formal.$*.status
	timeout $(FORMAL_TIMEOUT) sby -f formal/$(word 1,$(subst ., ,$*)).sby $(word 2,$(subst ., ,$*)) \
	  -d $(FORMAL_BUILD)/$* > $(FORMAL_BUILD)/$*.log 2>&1 \
	  && echo pass > $(RESULTS)/formal.$*.status || echo fail > $(RESULTS)/formal.$*.status
	@grep -h "summary:\|DONE" $(FORMAL_BUILD)/$*.log | tail -4

# Planted faults, each on a copy of the tree, each must fail its proof. FAULTS picks rows by id.
formal-faults:
	python3 formal/faults.py formal/faults.tsv $(FORMAL_BUILD)/faults $(FAULTS)

# Reachability of the proofs' main events at their depths, outside CI, one sby task each
FORMAL_COVERS := pool.cover maint.cover queue.cover deq.cover adm.cover repl.cover hold.cover \
  path.cover repl.cover_two pool.cover_two queue.cover_two path.cover_two queue.cover_wrap

formal-cover:
	mkdir -p $(FORMAL_BUILD)
	for cover in $(FORMAL_COVERS); do \
	  sby -f formal/$${cover%%.*}.sby $${cover#*.} -d $(FORMAL_BUILD)/$$cover > $(FORMAL_BUILD)/$$cover.log 2>&1; \
	  grep -h "Reached cover\|Unreached cover\|DONE" $(FORMAL_BUILD)/$$cover.log; \
	done
