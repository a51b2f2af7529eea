# MON1 TOP LEVEL
TOP_FLISTS := rtl/mon1.f rtl/mon1_chk.f rtl/common/sim.f dv/top/tb.f
TOP_GEN := cd $(ROOT)/dv/top && PYTHONPATH=$(ROOT)/dv/model $(PYTHON) gen_top.py
TOP_RUNARGS := +verilator+error+limit+1000
TOP_TESTS := random bank reset aligned corner gate stall disable window shortwindow fastinput late5 urban6
TOP_REGRESS_TESTS := agc enable geometry
TOP_RATES_TIMEOUT ?= 5400
TOP_TEST_TIMEOUT ?= 1800
TOP_REGRESS_TIMEOUT ?= 3600

# top-gen-NAME writes the case into build/tests/top_NAME; the case is NAME up to
# its first underscore, so top_directed_4state gets the directed case.
top-gen-%:
	@mkdir -p $(BUILD)/tests/top_$*
	@$(TOP_GEN) $(firstword $(subst _, ,$*)) $(BUILD)/tests/top_$* > $(BUILD)/tests/top_$*/gen.log

# Only Verilator counts line and branch coverage, so top_directed runs there.
$(eval $(call vl_test,top_directed,tb_mon1,$(TOP_FLISTS),$(TOP_RUNARGS),top-gen-directed))

# The other cases run in the four-state simulator, from a random two-state start of
# the design, where a case takes a quarter of Verilator's processor time and needs
# no build. Without that simulator they run in Verilator.
top_test = $(if $(value fourstate_test), \
  $(call fourstate_test,top_$(1),tb_mon1,$(TOP_FLISTS),,top-gen-$(1),pyr_mon1_top), \
  $(call vl_test,top_$(1),tb_mon1,$(TOP_FLISTS),$(TOP_RUNARGS),top-gen-$(1)))
$(foreach t,$(TOP_TESTS) $(TOP_REGRESS_TESTS),$(eval $(call top_test,$(t))))

# Runs of more than about one frame, in make regress. top_disable and top_window reach
# their features in make test.
TEST_TARGETS := $(filter-out $(TOP_REGRESS_TESTS:%=test-top_%),$(TEST_TARGETS))
REGRESS_TARGETS += $(TOP_REGRESS_TESTS:%=test-top_%)

# The testbench stops a case at its own cycle budget, so the wall-clock limit only
# catches a simulator that hangs, and it is set for a loaded machine.
$(TOP_TESTS:%=test-top_%) test-top_directed: TEST_TIMEOUT = $(TOP_TEST_TIMEOUT)
$(TOP_REGRESS_TESTS:%=test-top_%): TEST_TIMEOUT = $(TOP_REGRESS_TIMEOUT)
$(eval $(call fourstate_test,top_directed_4state,tb_mon1,$(TOP_FLISTS),,top-gen-directed_4state,pyr_mon1_top))

# Statistical run outside make test: detection at Eb/N0 3 dB and all 280 slots.
# The testbench checks every record and dumps it, and rates.py counts the dumped
# decisions against the truth.
.PHONY: top-rates
top-rates: top-gen-rates
	@TEST_TIMEOUT=$(TOP_RATES_TIMEOUT) $(ROOT)/dv/scripts/run_test.sh top_rates tb_mon1 "$(TOP_FLISTS)" "$(TOP_RUNARGS) +dump" || true
	@grep -E '^FIGURE' $(BUILD)/tests/top_rates/run.log || true
	@status=0; $(PYTHON) $(ROOT)/dv/top/rates.py $(BUILD)/tests/top_rates > $(BUILD)/tests/top_rates/rates.log || status=$$?; \
	  cat $(BUILD)/tests/top_rates/rates.log; \
	  grep -q '^TEST PASSED' $(BUILD)/tests/top_rates/run.log && exit $$status; exit 1

# Loaded bursts against the model's windows on a MON1 case (outside make test),
# for example make top-front-random
top-front-%:
	@mkdir -p $(BUILD)/tests/top_front_$*
	@$(TOP_GEN) $* $(BUILD)/tests/top_front_$* --windows > $(BUILD)/tests/top_front_$*/gen.log
	@$(ROOT)/dv/scripts/run_test.sh top_front_$* tb_mon1 "$(TOP_FLISTS) dv/ber/tap.f" "$(TOP_RUNARGS)" || true
	@$(PYTHON) $(ROOT)/dv/ber/front_compare.py $(BUILD)/tests/top_front_$* | tee $(BUILD)/tests/top_front_$*/front.log
