# Coverage-directed stimulus search

CDG_DIR := $(BUILD_DIR)/cdg
CDG_BIN := $(CDG_DIR)/tb_pf/Vtb_top
CDG_ARGS ?=
CDG_COV_FLAGS := --coverage-line --coverage-user

# Compile without optimization, because the search binary is built once per search and its
# build time outweighs the short runs. Warnings do not stop this build, because lint is the job
# of the lint target.
CDG_VFLAGS = $(subst -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2",,$(TB_VFLAGS)) -Wno-fatal $(TB_ROOT)/dv/cdg/cdg.vlt \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: cdg cdg-bin

$(CDG_BIN): $(TB_DEPS)
	@mkdir -p $(CDG_DIR)/tb_pf
	$(VERILATOR) $(CDG_VFLAGS) $(CDG_COV_FLAGS) -Mdir $(CDG_DIR)/tb_pf \
		-F $(TB_ROOT)/rtl/top/mbo_nvme_pf.f $(TB_COMMON_FILES) > $(CDG_DIR)/build.log 2>&1 || \
		(tail -n 30 $(CDG_DIR)/build.log; exit 1)

cdg-bin: $(CDG_BIN)

# Not part of CI; CDG_ARGS passes options to the search (see --help)
cdg: $(CDG_BIN)
	python3 $(TB_ROOT)/dv/cdg/search.py --bin $(CDG_BIN) --work $(CDG_DIR) $(CDG_ARGS)
