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

# Faults aimed at single checkers
# These show that a checker can fire and are run by hand, never by make mutants or CI. The copies
# keep the build's COVERAGE, and each run may print up to 20 assertion failures, so every
# assertion of the first failing cycle is named.
PROBE_TABLE := dv/mutants/probes.tsv
PROBE_JOBS ?= 1
PROBE_TESTS := $(sort $(shell awk -F'\t' '!/^\#/ && NF == 8 {sub(/^unit_/, "", $$7); print $$7}' $(PROBE_TABLE)))
PROBE_BINS := $(foreach t,$(PROBE_TESTS),$(BUILD_DIR)/unit/$(t)/V$($(t)_TOP))

.PHONY: probes

probes: $(PROBE_BINS) $(BUILD_DIR)/test_list.txt
	@command -v python3 >/dev/null || { echo "probes: python3 not found"; exit 1; }
	python3 -u dv/mutants/run_mutants.py --probes --root $(ROOT) --table $(PROBE_TABLE) \
		--list $(BUILD_DIR)/test_list.txt --build $(BUILD_DIR)/scratch \
		--jobs $(PROBE_JOBS) --build-jobs $(JOBS) --make-var COVERAGE=$(COVERAGE) \
		--run-arg +verilator+error+limit+20 --suite-logs $(BUILD_DIR)/logs \
		$(if $(PROBE_ONLY),--only $(PROBE_ONLY))
