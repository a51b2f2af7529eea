# MON4 TOP LEVEL
MON4_FLISTS := rtl/mon4.f rtl/mon4_chk.f rtl/common/sim.f dv/top/tb_mon4.f
MON4_GEN := cd $(ROOT)/dv/top && PYTHONPATH=$(ROOT)/dv/model $(PYTHON) gen_mon4.py
MON4_RUNARGS := +verilator+error+limit+1000
MON4_RATES_TIMEOUT ?= 9000

# Tests in make test run at most about one frame after their set-up. The runs over
# a frame go to make regress, each beside a shorter test of the same feature:
# mon4_aligned (two frames of every slot) beside mon4_aligned_frame (one frame), and
# mon4_detect_long and mon4_detect_random_long (4.1 frames) beside mon4_detect and
# mon4_detect_random.
MON4_TESTS := directed rings reset interferer stall skew skew_reset aligned_frame disable window \
  two_wave_agc two_wave_fixed detect detect_random late5 urban6
MON4_REGRESS := aligned detect_long detect_random_long
MON4_REGRESS_TIMEOUT ?= 3600

# mon4-gen-NAME writes the case into build/tests/mon4_NAME. The case is NAME when
# gen_mon4.py has it, else NAME up to its first underscore, so mon4_directed_4state
# gets the directed case.
MON4_CASES := directed rings reset interferer aligned aligned_frame stall skew skew_reset rates disable window \
  two_wave_agc two_wave_fixed detect detect_random detect_long detect_random_long late5 urban6
mon4_case = $(if $(filter $(1),$(MON4_CASES)),$(1),$(firstword $(subst _, ,$(1))))

mon4-gen-%:
	@mkdir -p $(BUILD)/tests/mon4_$*
	@$(MON4_GEN) $(call mon4_case,$*) $(BUILD)/tests/mon4_$* > $(BUILD)/tests/mon4_$*/gen.log

# Only Verilator counts line and branch coverage, so mon4_directed runs there. The
# other cases run in the four-state simulator from a random two-state start of the
# design, as the MON1 cases do, and in Verilator where that simulator is missing.
MON4_TEST_TIMEOUT ?= 1800
$(eval $(call vl_test,mon4_directed,tb_mon4,$(MON4_FLISTS),$(MON4_RUNARGS),mon4-gen-directed))
mon4_test = $(if $(value fourstate_test), \
  $(call fourstate_test,mon4_$(1),tb_mon4,$(MON4_FLISTS),,mon4-gen-$(1),pyr_mon4_top), \
  $(call vl_test,mon4_$(1),tb_mon4,$(MON4_FLISTS),$(MON4_RUNARGS),mon4-gen-$(1)))
$(foreach t,$(filter-out directed,$(MON4_TESTS)) $(MON4_REGRESS),$(eval $(call mon4_test,$(t))))
TEST_TARGETS := $(filter-out $(MON4_REGRESS:%=test-mon4_%),$(TEST_TARGETS))
REGRESS_TARGETS += $(MON4_REGRESS:%=test-mon4_%)
$(eval $(call fourstate_test,mon4_directed_4state,tb_mon4,$(MON4_FLISTS),,mon4-gen-directed_4state,pyr_mon4_top))

# The runs carry their own cycle watchdog, so the wall-clock limits only catch a
# simulator that hangs, and they are set for a loaded machine.
$(MON4_TESTS:%=test-mon4_%): TEST_TIMEOUT = $(MON4_TEST_TIMEOUT)
$(MON4_REGRESS:%=test-mon4_%): TEST_TIMEOUT = $(MON4_REGRESS_TIMEOUT)

# Statistical run outside make test, as top-rates with four antennas and the DMA
.PHONY: top-rates-mon4
top-rates-mon4: mon4-gen-rates
	@TEST_TIMEOUT=$(MON4_RATES_TIMEOUT) $(ROOT)/dv/scripts/run_test.sh mon4_rates tb_mon4 "$(MON4_FLISTS)" "$(MON4_RUNARGS) +dump" || true
	@grep -E '^FIGURE' $(BUILD)/tests/mon4_rates/run.log || true
	@status=0; $(PYTHON) $(ROOT)/dv/top/rates.py $(BUILD)/tests/mon4_rates > $(BUILD)/tests/mon4_rates/rates.log || status=$$?; \
	  cat $(BUILD)/tests/mon4_rates/rates.log; \
	  grep -q '^TEST PASSED' $(BUILD)/tests/mon4_rates/run.log && exit $$status; exit 1

# Loaded bursts against the model's windows, burst by burst, on the interferer case
# (outside make test). The back-end tap writes what the core loaded, and
# front_compare.py sets it beside the model's windows.
.PHONY: mon4-front
mon4-front:
	@mkdir -p $(BUILD)/tests/mon4_front
	@$(MON4_GEN) interferer $(BUILD)/tests/mon4_front --windows > $(BUILD)/tests/mon4_front/gen.log
	@$(ROOT)/dv/scripts/run_test.sh mon4_front tb_mon4 "$(MON4_FLISTS) dv/ber/tap.f" "$(MON4_RUNARGS)" || true
	@$(PYTHON) $(ROOT)/dv/ber/front_compare.py $(BUILD)/tests/mon4_front | tee $(BUILD)/tests/mon4_front/front.log
