# LINE AND BRANCH COVERAGE
# Every Verilator test build counts lines, branches and cover properties, and each run writes
# coverage.dat into its own test folder. VL_COVERAGE=0 builds without the counters, for runs
# whose coverage nobody reads.
VL_COVERAGE ?= 1
VL_COVERAGE_FLAGS     = $(if $(filter 1,$(VL_COVERAGE)),--coverage-line --coverage-user $(ROOT)/dv/coverage/coverage_off.vlt)
VL_COVERAGE_RUN_FLAGS = $(if $(filter 1,$(VL_COVERAGE)),+verilator+coverage+file+coverage.dat)
COVERAGE_TESTS ?=

.PHONY: coverage

# Merges the tests that ran since the last make test, or only COVERAGE_TESTS if given.
# The runs of make regress never count.
coverage:
	@$(PYTHON) $(ROOT)/dv/coverage/coverage.py --root $(ROOT) --build $(BUILD) \
	  $(if $(COVERAGE_TESTS),--tests $(COVERAGE_TESTS)) \
	  $(if $(REGRESS_TARGETS),--regress $(REGRESS_TARGETS:test-%=%))
