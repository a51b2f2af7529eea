NCO_FLISTS = rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/nco/rtl.f rtl/nco/chk.f \
  dv/unit/nco/tb_nco.f

LINT_UNITS += nco:pyr_nco:rtl/common/common.f,rtl/nco/rtl.f,rtl/nco/chk.f

# nco_case: test name, scenario, antennas, extra file lists
define nco_case
.PHONY: nco-gen-$(1)
nco-gen-$(1):
	@mkdir -p $(BUILD)/tests/$(1)
	@$(PYTHON) $(ROOT)/dv/unit/nco/gen_nco.py $(2) $(3) $(BUILD)/tests/$(1)
$(eval $(call vl_test,$(1),tb_nco,$(NCO_FLISTS) $(4),,nco-gen-$(1)))
endef

$(eval $(call nco_case,nco_tone,tone,4,))
$(eval $(call nco_case,nco_tone_ant1,tone,1,dv/unit/nco/ant1.f))
$(eval $(call nco_case,nco_loop,loop,4,))
$(eval $(call nco_case,nco_gear,gear,4,))
$(eval $(call nco_case,nco_late,late,4,))
$(eval $(call nco_case,nco_short,short,4,))
$(eval $(call nco_case,nco_reset,reset,4,))
$(eval $(call nco_case,nco_reset_ant1,reset,1,dv/unit/nco/ant1.f))
