# Pyrolusite-RX build, lint and test entry points
SHELL       := /bin/bash
.SHELLFLAGS := -eo pipefail -c
ROOT        := $(abspath .)
BUILD       ?= $(ROOT)/build
PYTHON      ?= python3
VERILATOR   ?= verilator
SLANG       ?= slang
SEED        ?= 1
JOBS        ?= $(shell nproc)
TEST_TIMEOUT ?= 900

.DEFAULT_GOAL := help

# Simulation models of the ASAP7 memory macros are recognised by their module
# names. Synthesis and elaboration keep them out and take the macros as black boxes.
MACRO_PATTERN := fake(ram7?|regfile)_[0-9]+x[0-9]+

export ROOT BUILD PYTHON VERILATOR SLANG SEED JOBS TEST_TIMEOUT MACRO_PATTERN

# SIMULATION FLAGS
# Splitting large generated functions keeps the C++ compile of the whole core
# under a minute; without it one file took over ten.
VL_TEST_FLAGS = --binary --timing --assert -O2 -j 2 \
  --output-split 5000 --output-split-cfuncs 1000 \
  -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
  --x-assign unique --x-initial unique $(VL_COVERAGE_FLAGS)
VL_RUN_FLAGS  = +verilator+rand+reset+2 +verilator+seed+$(SEED) $(VL_COVERAGE_RUN_FLAGS)
export VL_TEST_FLAGS VL_RUN_FLAGS

# The compiler cache serves the mutant builds most, since each mutant copy
# recompiles the same runtime and unchanged modules.
OBJCACHE   ?= $(if $(shell command -v ccache),ccache)
OBJCACHE   := $(OBJCACHE)
CCACHE_DIR ?= $(BUILD)/ccache
export OBJCACHE CCACHE_DIR

# LINT FLAGS
# Every Verilator waiver sits in rtl/lint_waivers.vlt with its reason.
VL_LINT_FLAGS = --lint-only -Wall $(ROOT)/rtl/lint_waivers.vlt

# slang runs with every warning as an error, less these groups:
#  case-redundant-default, case-enum-explicit: we keep a default arm in case
#    statements so that synthesis returns an unused state code to a legal
#    state, and that arm stands for the enum values a case does not name.
#  sign-compare, sign-conversion, arith-op-mismatch: parameter arithmetic mixes
#    int, int unsigned and the integer that $clog2 returns on nearly every line,
#    and loop indices compare with unsigned bounds. Verilator's WIDTH checks
#    still cover the widths of signal arithmetic.
#  unused-but-set-variable: deliberately unused bits are collected in signals
#    named unused_*, the form Verilator's UNUSED check accepts.
#  unused-package-parameter, unused-package-typedef: the shared package serves
#    every unit, and one unit uses only part of it.
#  unused-def: a unit is linted with the whole common list, of which it
#    instantiates only some modules.
SLANG_FLAGS = -Weverything -Werror --error-limit 0 \
  -Wno-case-redundant-default \
  -Wno-case-enum-explicit \
  -Wno-sign-compare \
  -Wno-sign-conversion \
  -Wno-arith-op-mismatch \
  -Wno-unused-but-set-variable \
  -Wno-unused-package-parameter \
  -Wno-unused-package-typedef \
  -Wno-unused-def
export VL_LINT_FLAGS SLANG_FLAGS

# CHECKED DESIGNS
# lint and elab run on every shipped build whose file list exists and on every
# registered unit. A unit registers itself from its dv/unit/<unit>/unit.mk with
#   LINT_UNITS += name:top:list.f,list.f
# where the file lists are paths from the repository root, separated by commas
# (for example nco:pyr_nco:rtl/common/common.f,rtl/nco/rtl.f,rtl/nco/chk.f).
# elab reads the same lists less any chk.f (checkers) and sim.f (simulation
# models), and takes every macro model found under rtl/ as a black box.
BUILDS     := mon1:pyr_mon1_top:rtl/mon1.f,rtl/mon1_chk.f,rtl/common/sim.f \
              mon4:pyr_mon4_top:rtl/mon4.f,rtl/mon4_chk.f,rtl/common/sim.f
LINT_UNITS :=
TEST_TARGETS :=
REGRESS_TARGETS :=

comma := ,
check_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(CHECK_ENTRIES))))
check_top   = $(call check_field,$(1),2)
check_lists = $(subst $(comma), ,$(call check_field,$(1),3))
check_rtl_lists = $(filter-out %chk.f %/sim.f sim.f,$(call check_lists,$(1)))

# vl_test: name, top module, file lists, run arguments, prerequisite targets
# Every testbench and file-list set is built once by a target of its own, so that
# no job slot waits on a build that another test has started. With REUSE_CASES=1
# the prerequisites are skipped, for a case folder that is already written.
empty :=
space := $(empty) $(empty)
vl_build_target = vl-build-$(1)@$(subst /,.,$(subst $(space),+,$(strip $(2))))

define vl_build
ifndef $(1)_defined
$(1)_defined := 1
.PHONY: $(1)
$(1):
	@$(ROOT)/dv/scripts/build_tb.sh $(2) "$(3)" > /dev/null || true
endif
endef

define vl_test
$(eval $(call vl_build,$(call vl_build_target,$(2),$(3)),$(2),$(3)))
.PHONY: test-$(1)
test-$(1): $(if $(filter 1,$(REUSE_CASES)),,$(5)) $(call vl_build_target,$(2),$(3))
	@$(ROOT)/dv/scripts/run_test.sh $(1) $(2) "$(3)" "$(4)"
TEST_TARGETS += test-$(1)
test-$(1)_build := $(call vl_build_target,$(2),$(3))
endef

# vl_test_regress: as vl_test, for a long run that make regress holds instead of
# make test. make test-NAME still runs it alone.
define vl_test_regress
$(call vl_test,$(1),$(2),$(3),$(4),$(5))
TEST_TARGETS := $$(filter-out test-$(1),$$(TEST_TARGETS))
REGRESS_TARGETS += test-$(1)
endef

# Team tool steps (elab, synth, the second simulator) come first, so that the
# unit and top-level makefiles can use their functions.
-include tools/tools.mk
include $(sort $(wildcard dv/unit/*/*.mk))
-include $(wildcard dv/top/top.mk dv/top/mon4.mk)
-include $(wildcard dv/ber/ber.mk)
-include $(wildcard dv/model/model.mk)
-include $(wildcard dv/formal/formal.mk)
-include $(wildcard dv/coverage/coverage.mk)

CHECK_ENTRIES = $(LINT_UNITS) \
  $(foreach b,$(BUILDS),$(if $(wildcard $(firstword $(subst $(comma), ,$(word 3,$(subst :, ,$(b)))))),$(b)))
CHECK_NAMES = $(foreach e,$(CHECK_ENTRIES),$(word 1,$(subst :, ,$(e))))

.PHONY: help test regress times times-regress lint mutants ci clean list

help:
	@echo "make lint      Verilator and slang on the builds and registered units"
	@echo "make elab      synthesis in lint mode: latches, loops, drivers"
	@echo "make test      every registered unit and top-level test"
	@echo "make test-X    one test"
	@echo "make regress   the multi-frame runs outside CI"
	@echo "make times     processor seconds of the runs and builds of make test"
	@echo "make coverage  line, branch and cover-point counts of the tests that ran"
	@echo "make formal    SymbiYosys proofs and cover runs"
	@echo "make mutants   mutant runs of the active units"
	@echo "make ci        lint, elab, test, coverage, formal and mutants, as CI runs them"
	@echo "make synth     synthesis of SYNTH_TOP from SYNTH_FLIST (default MON1)"
	@echo "make list      registered tests and checked designs"

list:
	@echo "tests: $(TEST_TARGETS:test-%=%)"
	@echo "regression tests: $(REGRESS_TARGETS:test-%=%)"
	@echo "checked designs: $(CHECK_NAMES)"

# TESTS
# The top-level tests are the longest, so their builds start first, then the
# tests in the order of TEST_FIRST, then the unit tests.
TEST_FIRST  ?= test-mon4_ber test-mon4_reset test-mon4_rings test-mon4_% test-top_disable test-top_aligned test-top_random test-top_%
first_unique = $(if $(1),$(firstword $(1)) $(call first_unique,$(filter-out $(firstword $(1)),$(1))))
TEST_LEAD    = $(call first_unique,$(foreach p,$(TEST_FIRST),$(filter $(p),$(TEST_TARGETS))))
TEST_ORDER   = $(call first_unique,$(foreach t,$(TEST_LEAD),$($(t)_build))) \
  $(TEST_LEAD) $(filter-out $(TEST_LEAD),$(TEST_TARGETS))

# test-mon4_ber runs the MON4 testbench from its own recipe, so it waits for the
# shared build here rather than in a job slot.
ifneq ($(filter test-mon4_ber,$(TEST_TARGETS) $(REGRESS_TARGETS)),)
test-mon4_ber: $(call vl_build_target,tb_mon4,$(MON4_FLISTS))
endif

test:
	@rm -rf $(BUILD)/results
	@rm -f $(BUILD)/exe/*/failed
	@$(if $(TEST_TARGETS),$(MAKE) --no-print-directory -k -j$(JOBS) $(TEST_ORDER) || true,echo "no tests are registered")
	@$(ROOT)/dv/scripts/summary.sh $(TEST_TARGETS:test-%=%)

# Multi-frame runs outside CI, with the same checks; the known failures apply.
regress:
	@rm -rf $(BUILD)/results
	@$(if $(REGRESS_TARGETS),$(MAKE) --no-print-directory -k -j$(JOBS) $(REGRESS_TARGETS) || true,echo "no regression tests are registered")
	@$(ROOT)/dv/scripts/summary.sh $(REGRESS_TARGETS:test-%=%)

# The figures of the last run; make times-regress gives those of make regress.
times:
	@$(ROOT)/dv/scripts/cpu_times.sh $(TEST_TARGETS:test-%=%)

times-regress:
	@$(ROOT)/dv/scripts/cpu_times.sh $(REGRESS_TARGETS:test-%=%)

# LINT
lint:
	@rm -rf $(BUILD)/lint/results
	@$(if $(CHECK_NAMES),$(MAKE) --no-print-directory -k -j$(JOBS) $(CHECK_NAMES:%=lint-%) || true,echo "lint: no build list and no registered unit")
	@RESULTS_DIR=$(BUILD)/lint/results KNOWN_FAILURES=/dev/null SUMMARY_LABEL=lint \
	  $(ROOT)/dv/scripts/summary.sh $(CHECK_NAMES)

lint-%:
	@$(ROOT)/dv/scripts/lint.sh $* "$(call check_top,$*)" "$(call check_lists,$*)"

# MUTANTS
mutants:
	@$(ROOT)/dv/mutants/run.sh

# CI
# Every stage runs even if an earlier one fails; the run fails if any did.
CI_STAGES := lint elab test coverage formal mutants
ci:
	@rm -rf $(BUILD)/ci
	@mkdir -p $(BUILD)/ci
	@for stage in $(CI_STAGES); do \
	  echo "=== $$stage"; \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$stage MUTANT_BASELINE=reuse 2>&1 | tee $(BUILD)/ci/$$stage.log; \
	  then echo "$$stage passed" >> $(BUILD)/ci/status; \
	  else echo "$$stage FAILED" >> $(BUILD)/ci/status; fi; \
	  echo "$$stage $$(( $$(date +%s) - start ))" >> $(BUILD)/ci/seconds; \
	done
	@$(ROOT)/dv/scripts/ci_summary.sh $(CI_STAGES)

clean:
	rm -rf $(BUILD)
