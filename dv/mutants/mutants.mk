# Planted-fault runs

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_JOBS ?= $(JOBS)
MUTANT_BUILD_JOBS ?= 1
MUTANT_TESTS := $(sort $(shell awk -F'\t' '!/^\#/ && NF == 8 {sub(/^unit_/, "", $$7); print $$7}' $(MUTANT_TABLE)))
MUTANT_BINS := $(foreach t,$(MUTANT_TESTS),$(BUILD_DIR)/unit/$(t)/V$($(t)_TOP))

.PHONY: mutants

# Build the unmodified benches here, then plant each fault in its own copy
mutants: $(MUTANT_BINS) $(BUILD_DIR)/test_list.txt
	@command -v python3 >/dev/null || { echo "mutants: python3 not found"; exit 1; }
	python3 -u dv/mutants/run_mutants.py --root $(ROOT) --table $(MUTANT_TABLE) \
		--list $(BUILD_DIR)/test_list.txt --build $(BUILD_DIR)/mutants \
		--jobs $(MUTANT_JOBS) --build-jobs $(MUTANT_BUILD_JOBS) --durations dv/tests/durations.txt \
		--mutant-durations dv/mutants/durations.txt --suite-logs $(BUILD_DIR)/logs \
		$(if $(MUTANT_ONLY),--only $(MUTANT_ONLY))
