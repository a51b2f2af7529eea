LINT_UNITS += comb_ref:pyr_comb_ref:rtl/common/common.f,rtl/combiner/ref.f

# COMBINER REFERENCE CHANNEL
COMB_REF_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f \
  rtl/combiner/ref.f rtl/combiner/ref_chk.f dv/unit/comb_ref/tb.f

COMB_REF_ERRS := +verilator+error+limit+50

# comb_ref-gen-NAME: generator mode and seed
define comb_ref_case
.PHONY: comb_ref-gen-$(1)
comb_ref-gen-$(1):
	@mkdir -p $(BUILD)/tests/comb_ref_$(1)
	@cd $(ROOT)/dv/unit/comb_ref && $(PYTHON) gen_comb_ref.py $(2) $(BUILD)/tests/comb_ref_$(1) --seed $(3) \
	  > $(BUILD)/tests/comb_ref_$(1)/gen.log
endef

$(eval $(call comb_ref_case,main,main,21))
$(eval $(call comb_ref_case,reset,reset,22))
$(eval $(call comb_ref_case,cycles,cycles,23))
$(eval $(call comb_ref_case,range,range,24))

$(eval $(call vl_test,comb_ref_main,tb_comb_ref,$(COMB_REF_FLISTS),+out_ready_pct=60 +gap_max=20 $(COMB_REF_ERRS),comb_ref-gen-main))
$(eval $(call vl_test,comb_ref_reset,tb_comb_ref,$(COMB_REF_FLISTS),+out_ready_pct=50 +gap_max=5 +clears=10 +resets=10 $(COMB_REF_ERRS),comb_ref-gen-reset))
$(eval $(call vl_test,comb_ref_range,tb_comb_ref,$(COMB_REF_FLISTS),+out_ready_pct=70 +gap_max=10 $(COMB_REF_ERRS),comb_ref-gen-range))
$(eval $(call vl_test,comb_ref_cycles,tb_comb_ref,$(COMB_REF_FLISTS),+out_ready_pct=100 +gap_max=0 +budget=400 $(COMB_REF_ERRS),comb_ref-gen-cycles))
