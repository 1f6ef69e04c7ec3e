# Coverage-directed stimulus search

CDG_DIR := $(BUILD_DIR)/cdg
CDG_BIN ?= $(TB_PF_BIN)
CDG_BASELINE ?= $(wildcard $(BUILD_DIR)/cov_merged.dat)
CDG_ARGS ?=

.PHONY: cdg

# Run the search on the suite's PF binary, which carries line and branch coverage, and start
# from the merged data of the last make coverage when there is one. Not part of CI.
cdg: $(CDG_BIN)
	@test "$(COVERAGE)" = 1 || { echo "cdg: FAIL the search reads coverage, so COVERAGE must be 1"; exit 1; }
	@echo "cdg: baseline $(or $(CDG_BASELINE),none)"
	python3 $(TB_ROOT)/dv/cdg/search.py --bin $(CDG_BIN) --work $(CDG_DIR) \
		$(addprefix --baseline ,$(CDG_BASELINE)) $(CDG_ARGS)
