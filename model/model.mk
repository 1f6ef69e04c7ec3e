# Protocol models

MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD_DIR ?= $(abspath $(MODEL_DIR)/..)/build
MODEL_OUT := $(BUILD_DIR)/model

RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

# name:source:constants:expected outcome
MODEL_CHECKS := \
  nvme_queue:nvme_queue.m::pass \
  sq_pipeline_one_queue:sq_pipeline.m::pass \
  sq_pipeline_two_queues:sq_pipeline.m:QUEUE_COUNT=2,MAX_SIZE=2:pass \
  sq_pipeline_without_s5:sq_pipeline.m:BYPASS_STAGES=2:fail

.PHONY: model
model:
	@if ! command -v $(RUMUR) > /dev/null 2>&1; then \
	  echo "model: $(RUMUR) not found, install the Debian package rumur (apt-get install -y rumur)"; \
	  echo "0 passed, 1 failed"; \
	  exit 1; \
	fi
	@if ! command -v $(MODEL_CC) > /dev/null 2>&1; then \
	  echo "model: $(MODEL_CC) not found"; \
	  echo "0 passed, 1 failed"; \
	  exit 1; \
	fi
	@mkdir -p $(MODEL_OUT)
	@echo "model: $$($(RUMUR) --version), $(MODEL_THREADS) threads, $(MODEL_TIMEOUT) s limit per check"
	@passed=0; failed=0; \
	for check in $(MODEL_CHECKS); do \
	  name=$${check%%:*}; rest=$${check#*:}; \
	  source=$${rest%%:*}; rest=$${rest#*:}; \
	  constants=$${rest%%:*}; expect=$${rest#*:}; \
	  if RUMUR=$(RUMUR) MODEL_CC=$(MODEL_CC) MODEL_THREADS=$(MODEL_THREADS) MODEL_TIMEOUT=$(MODEL_TIMEOUT) \
	     sh $(MODEL_DIR)/run_check.sh $$name $(MODEL_DIR)/$$source "$$constants" $$expect $(MODEL_OUT); then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
