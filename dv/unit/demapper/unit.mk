DEMAP_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/demapper/rtl.f \
  rtl/demapper/chk.f dv/unit/demapper/tb.f
DEMAP_GEN := $(PYTHON) $(ROOT)/dv/unit/demapper/gen_demapper.py

LINT_UNITS += demapper:pyr_demapper:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f,rtl/demapper/rtl.f,rtl/demapper/chk.f

.PHONY: demapper-gen-%
demapper-gen-%:
	@mkdir -p $(BUILD)/tests/demapper_$*
	@$(DEMAP_GEN) $* $(BUILD)/tests/demapper_$*

$(eval $(call vl_test,demapper_gmsk,tb_demapper,$(DEMAP_FLISTS),,demapper-gen-gmsk))
$(eval $(call vl_test,demapper_8psk,tb_demapper,$(DEMAP_FLISTS),,demapper-gen-8psk))
$(eval $(call vl_test,demapper_flow,tb_demapper,$(DEMAP_FLISTS),,demapper-gen-flow))

# The flow case again in four states, every datapath register starting at x.
.PHONY: demapper-gen-flow-4state
demapper-gen-flow-4state:
	@mkdir -p $(BUILD)/tests/demapper_flow_4state
	@$(DEMAP_GEN) flow $(BUILD)/tests/demapper_flow_4state

$(eval $(call fourstate_test,demapper_flow_4state,tb_demapper,$(DEMAP_FLISTS),,demapper-gen-flow-4state,))
