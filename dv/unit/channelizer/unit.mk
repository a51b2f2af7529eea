CHANNELIZER_FLISTS = rtl/common/common.f rtl/common/sim.f rtl/common/chk.f \
  rtl/channelizer/rtl.f rtl/channelizer/chk.f dv/unit/channelizer/tb.f

channelizer-gen-%:
	@mkdir -p $(BUILD)/tests/channelizer_$*
	@$(PYTHON) $(ROOT)/dv/unit/channelizer/chan_gen.py $* $(BUILD)/tests/channelizer_$* \
	  > $(BUILD)/tests/channelizer_$*/gen.log

define channelizer_test
$(eval $(call vl_test,channelizer_$(1)4,tb_channelizer_mon4,$(CHANNELIZER_FLISTS),,channelizer-gen-$(1)4))
$(eval $(call vl_test,channelizer_$(1)1,tb_channelizer_mon1,$(CHANNELIZER_FLISTS),,channelizer-gen-$(1)1))
endef

$(foreach t,tone random rate burst gain reset skew,$(eval $(call channelizer_test,$(t))))

# Four-state runs start every register at x.
channelizer-gen4s-%:
	@mkdir -p $(BUILD)/tests/channelizer_$*_4state
	@$(PYTHON) $(ROOT)/dv/unit/channelizer/chan_gen.py $* $(BUILD)/tests/channelizer_$*_4state \
	  > $(BUILD)/tests/channelizer_$*_4state/gen.log

$(eval $(call fourstate_test,channelizer_reset4_4state,tb_channelizer_mon4,$(CHANNELIZER_FLISTS),,channelizer-gen4s-reset4,))
$(eval $(call fourstate_test,channelizer_reset1_4state,tb_channelizer_mon1,$(CHANNELIZER_FLISTS),,channelizer-gen4s-reset1,))
$(eval $(call fourstate_test,channelizer_random4_4state,tb_channelizer_mon4,$(CHANNELIZER_FLISTS),,channelizer-gen4s-random4,))

# From x with eight frames taken before the prototype is written and every carrier
# disabled. The bins of those frames are unknown and must reach no word.
channelizer-genx-%:
	@mkdir -p $(BUILD)/tests/channelizer_xstart$*_4state
	@$(PYTHON) $(ROOT)/dv/unit/channelizer/chan_gen.py tone$* $(BUILD)/tests/channelizer_xstart$*_4state \
	  > $(BUILD)/tests/channelizer_xstart$*_4state/gen.log

$(eval $(call fourstate_test,channelizer_xstart4_4state,tb_channelizer_mon4,$(CHANNELIZER_FLISTS),+early_frames=8,channelizer-genx-4,))
$(eval $(call fourstate_test,channelizer_xstart1_4state,tb_channelizer_mon1,$(CHANNELIZER_FLISTS),+early_frames=8,channelizer-genx-1,))

LINT_UNITS += channelizer:pyr_channelizer:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f,rtl/channelizer/rtl.f,rtl/channelizer/chk.f
