DMA_SMOKE_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/dma/rtl.f \
  rtl/dma/chk.f dv/unit/dma/tb.f

LINT_UNITS += dma:pyr_dma:rtl/common/common.f,rtl/common/sim.f,rtl/common/chk.f,rtl/dma/rtl.f,rtl/dma/chk.f

.PHONY: dma-smoke-gen
dma-smoke-gen:
	@mkdir -p $(BUILD)/tests/dma_smoke
	@$(PYTHON) $(ROOT)/dv/unit/dma/gen_dma_smoke.py $(BUILD)/tests/dma_smoke

$(eval $(call vl_test,dma_smoke,tb_dma_smoke,$(DMA_SMOKE_FLISTS),,dma-smoke-gen))
