PRE_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/prefilter/rtl.f \
  rtl/prefilter/chk.f
PRE_GEN := $(PYTHON) $(ROOT)/dv/unit/prefilter/gen_prefilter.py

LINT_UNITS += prefilter:pyr_prefilter:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f,rtl/prefilter/rtl.f,rtl/prefilter/chk.f
LINT_UNITS += prefilter_solver:pyr_dfe_solver:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f,rtl/prefilter/rtl.f,rtl/prefilter/chk.f

.PHONY: prefilter-gen-%
prefilter-gen-%:
	@mkdir -p $(BUILD)/tests/prefilter_$*
	@$(PRE_GEN) $* $(BUILD)/tests/prefilter_$*

$(eval $(call vl_test,prefilter_solver,tb_dfe_solver,$(PRE_FLISTS) dv/unit/prefilter/tb_solver.f,,prefilter-gen-solver))
$(eval $(call vl_test,prefilter_bursts,tb_prefilter,$(PRE_FLISTS) dv/unit/prefilter/tb.f,,prefilter-gen-bursts))
$(eval $(call vl_test,prefilter_flow,tb_prefilter,$(PRE_FLISTS) dv/unit/prefilter/tb.f,,prefilter-gen-flow))
$(eval $(call vl_test,prefilter_saturate,tb_prefilter,$(PRE_FLISTS) dv/unit/prefilter/tb.f,+saturate,prefilter-gen-saturate))

# The flow case again in four states, every register without reset starting at x.
.PHONY: prefilter-gen-flow-4state
prefilter-gen-flow-4state:
	@mkdir -p $(BUILD)/tests/prefilter_flow_4state
	@$(PRE_GEN) flow $(BUILD)/tests/prefilter_flow_4state

$(eval $(call fourstate_test,prefilter_flow_4state,tb_prefilter,$(PRE_FLISTS) dv/unit/prefilter/tb.f,,prefilter-gen-flow-4state,))
