LINT_UNITS += combiner:pyr_combiner:rtl/common/common.f,rtl/common/sim.f,rtl/prefilter/rtl.f,rtl/combiner/rtl.f

# COMBINER STAGE WITH ITS REAL PARTS
COMB_STAGE_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/prefilter/rtl.f \
  rtl/prefilter/chk.f rtl/combiner/rtl.f \
  rtl/combiner/chk.f \
  dv/unit/comb_stage/tb.f

.PHONY: comb-stage-gen
comb-stage-gen:
	@mkdir -p $(BUILD)/tests/comb_stage
	@$(PYTHON) $(ROOT)/dv/unit/comb_stage/gen_comb_stage.py $(BUILD)/tests/comb_stage --seed 31 \
	  > $(BUILD)/tests/comb_stage/gen.log

$(eval $(call vl_test,comb_stage,tb_comb_stage,$(COMB_STAGE_FLISTS),+seed=5 +budget=4000,comb-stage-gen))
