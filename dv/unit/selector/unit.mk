LINT_UNITS += selector:pyr_selector:rtl/common/common.f,rtl/common/sim.f,rtl/selector/deps.f,rtl/selector/rtl.f
LINT_UNITS += loader:pyr_burst_loader:rtl/common/common.f,rtl/common/sim.f,rtl/selector/deps.f,rtl/selector/rtl.f

# BURST LOADER AND SELECTOR
SELECTOR_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/selector/deps.f \
  rtl/selector/rtl.f dv/unit/selector/derot_chk.f dv/unit/selector/tb.f
SELECTOR_GEN := cd $(ROOT)/dv/unit/selector && $(PYTHON) gen_selector.py

# selector-gen-NAME: MODE [generator options]
define selector_case
.PHONY: selector-gen-$(1)
selector-gen-$(1):
	@mkdir -p $(BUILD)/tests/selector_$(1)
	@$(SELECTOR_GEN) $(2) $(BUILD)/tests/selector_$(1) $(3) > $(BUILD)/tests/selector_$(1)/gen.log
endef

SELECTOR_MAIN_GEN := --antennas 1 --count 120 --loop-quality 24 --seed 11
SELECTOR_MAIN_ARGS := +mem_ready_pct=60 +mem_stall_permille=3 +mem_stall_max=600 \
  +pre_ready_pct=50 +pre_free_pct=75 +pre_hold_max=500 +job_gap_max=30

$(eval $(call selector_case,main,main,$(SELECTOR_MAIN_GEN)))
$(eval $(call selector_case,main_4state,main,$(SELECTOR_MAIN_GEN)))
$(eval $(call selector_case,latency,main,--antennas 1 --count 60 --loop-quality 0 --seed 12))
$(eval $(call selector_case,reset,reset,--antennas 1 --count 150 --loop-quality 60 --seed 13))
$(eval $(call selector_case,cycles,cycles,--antennas 1 --count 40 --loop-quality 255 --seed 14))
$(eval $(call selector_case,a4,main,--antennas 4 --count 80 --loop-quality 200 --seed 15))
$(eval $(call selector_case,free_anytime,main,--antennas 1 --count 30 --loop-quality 24 --seed 16))

SELECTOR_ERRS := +verilator+error+limit+50

$(eval $(call vl_test,selector_main,tb_selector_mon1,$(SELECTOR_FLISTS),$(SELECTOR_MAIN_ARGS) $(SELECTOR_ERRS),selector-gen-main))
$(eval $(call fourstate_test,selector_main_4state,tb_selector_mon1,$(SELECTOR_FLISTS),$(SELECTOR_MAIN_ARGS),selector-gen-main_4state,pyr_selector))
$(eval $(call vl_test,selector_latency,tb_selector_mon1,$(SELECTOR_FLISTS),+mem_latency=8 +mem_ready_pct=80 +pre_ready_pct=70 $(SELECTOR_ERRS),selector-gen-latency))
$(eval $(call vl_test,selector_reset,tb_selector_mon1,$(SELECTOR_FLISTS),+resets=16 +mem_ready_pct=70 +pre_ready_pct=40 +pre_hold_max=300 $(SELECTOR_ERRS),selector-gen-reset))
$(eval $(call vl_test,selector_cycles,tb_selector_mon1,$(SELECTOR_FLISTS),+mem_ready_pct=100 +mem_stall_permille=0 +pre_ready_pct=100 +pre_free_pct=100 +pre_hold_max=0 +job_gap_max=0 +check_budget=1 $(SELECTOR_ERRS),selector-gen-cycles))
$(eval $(call vl_test,selector_a4,tb_selector_a4,$(SELECTOR_FLISTS),$(SELECTOR_MAIN_ARGS) $(SELECTOR_ERRS),selector-gen-a4))
$(eval $(call vl_test,selector_free_anytime,tb_selector_mon1,$(SELECTOR_FLISTS),$(SELECTOR_MAIN_ARGS) +pre_free_anytime=1 +pre_free_pct=60 $(SELECTOR_ERRS),selector-gen-free_anytime))
