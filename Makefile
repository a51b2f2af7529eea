# Pyrolusite-RX build, lint and test entry points
SHELL       := /bin/bash
.SHELLFLAGS := -eo pipefail -c
ROOT        := $(abspath .)
BUILD       ?= $(ROOT)/build
PYTHON      ?= python3
VERILATOR   ?= verilator
SEED        ?= 1
JOBS        ?= $(shell nproc)

export ROOT BUILD PYTHON VERILATOR SEED

# SIMULATION FLAGS
VL_TEST_FLAGS = --binary --timing --assert -O2 -j 2 \
  -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
  --x-assign unique --x-initial unique
VL_RUN_FLAGS  = +verilator+rand+reset+2 +verilator+seed+$(SEED)
export VL_TEST_FLAGS VL_RUN_FLAGS

TEST_TARGETS :=
LINT_TARGETS :=

# vl_test: name, top module, file lists, run arguments, prerequisite targets
define vl_test
.PHONY: test-$(1)
test-$(1): $(5)
	@$(ROOT)/dv/scripts/run_test.sh $(1) $(2) "$(3)" "$(4)"
TEST_TARGETS += test-$(1)
endef

include $(sort $(wildcard dv/unit/*/unit.mk))
-include $(wildcard dv/top/top.mk)
-include tools/tools.mk

.PHONY: test test-all clean
test:
	@rm -rf $(BUILD)/results
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(TEST_TARGETS) || true
	@$(ROOT)/dv/scripts/summary.sh $(TEST_TARGETS:test-%=%)

clean:
	rm -rf $(BUILD)
