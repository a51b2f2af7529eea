STREAM_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/stream_out/rtl.f \
  rtl/stream_out/chk.f dv/unit/stream_out/tb.f

LINT_UNITS += stream_out:pyr_stream_out:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f,rtl/stream_out/rtl.f,rtl/stream_out/chk.f

.PHONY: stream_out-gen
stream_out-gen:
	@mkdir -p $(BUILD)/tests/stream_out_flow
	@$(PYTHON) $(ROOT)/dv/unit/stream_out/gen_stream_out.py $(BUILD)/tests/stream_out_flow

$(eval $(call vl_test,stream_out_flow,tb_stream_out,$(STREAM_FLISTS),,stream_out-gen))

# The same case in four states, every datapath register starting at x.
.PHONY: stream_out-gen-4state
stream_out-gen-4state:
	@mkdir -p $(BUILD)/tests/stream_out_flow_4state
	@$(PYTHON) $(ROOT)/dv/unit/stream_out/gen_stream_out.py $(BUILD)/tests/stream_out_flow_4state

$(eval $(call fourstate_test,stream_out_flow_4state,tb_stream_out,$(STREAM_FLISTS),,stream_out-gen-4state,))
