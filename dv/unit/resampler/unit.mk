RESAMP_FLISTS = rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/nco/rtl.f \
  rtl/nco/chk.f rtl/resampler/rtl.f rtl/resampler/chk.f dv/unit/resampler/tb_resampler.f

# The estimate hold is shared with the NCO and comes from its file list.
LINT_UNITS += resampler:pyr_resampler:rtl/common/common.f,rtl/common/sim.f,rtl/nco/rtl.f,rtl/nco/chk.f,rtl/resampler/rtl.f,rtl/resampler/chk.f

# resamp_case: test name, scenario, antennas, extra file lists
define resamp_case
.PHONY: resamp-gen-$(1)
resamp-gen-$(1):
	@mkdir -p $(BUILD)/tests/$(1)
	@$(PYTHON) $(ROOT)/dv/unit/resampler/gen_resamp.py $(2) $(3) $(BUILD)/tests/$(1)
$(eval $(call vl_test,$(1),tb_resampler,$(RESAMP_FLISTS) $(4),,resamp-gen-$(1)))
endef

$(eval $(call resamp_case,resampler_farrow,farrow,4,))
$(eval $(call resamp_case,resampler_farrow_ant1,farrow,1,dv/unit/resampler/ant1.f))
$(eval $(call resamp_case,resampler_loop,loop,4,))
$(eval $(call resamp_case,resampler_ramp,ramp,4,))
$(eval $(call resamp_case,resampler_late,late,4,))
$(eval $(call resamp_case,resampler_short,short,4,))
$(eval $(call resamp_case,resampler_reset,reset,4,))
$(eval $(call resamp_case,resampler_reset_ant1,reset,1,dv/unit/resampler/ant1.f))
