EQ_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/equalizer/rtl.f \
  rtl/equalizer/chk.f dv/unit/equalizer/tb.f
EQ_GEN := $(PYTHON) $(ROOT)/dv/unit/equalizer/gen_equalizer.py

LINT_UNITS += equalizer:pyr_equalizer:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f,rtl/equalizer/rtl.f,rtl/equalizer/chk.f

.PHONY: equalizer-gen-% equalizer-gen-flow-4state
equalizer-gen-%:
	@mkdir -p $(BUILD)/tests/equalizer_$*
	@$(EQ_GEN) $* $(BUILD)/tests/equalizer_$*

equalizer-gen-flow-4state:
	@mkdir -p $(BUILD)/tests/equalizer_flow_4state
	@$(EQ_GEN) flow $(BUILD)/tests/equalizer_flow_4state

$(eval $(call vl_test,equalizer_gmsk,tb_equalizer,$(EQ_FLISTS),,equalizer-gen-gmsk))
$(eval $(call vl_test,equalizer_8psk,tb_equalizer,$(EQ_FLISTS),,equalizer-gen-8psk))
$(eval $(call vl_test,equalizer_stress,tb_equalizer,$(EQ_FLISTS),,equalizer-gen-stress))
$(eval $(call vl_test,equalizer_flow,tb_equalizer,$(EQ_FLISTS),,equalizer-gen-flow))
$(eval $(call vl_test,equalizer_lopsided,tb_equalizer,$(EQ_FLISTS),,equalizer-gen-lopsided))

# The flow case again in four states, every datapath register starting at x.
$(eval $(call fourstate_test,equalizer_flow_4state,tb_equalizer,$(EQ_FLISTS),,equalizer-gen-flow-4state,))
