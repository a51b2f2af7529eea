DMA_FLISTS := rtl/common/common.f rtl/common/sim.f rtl/common/chk.f rtl/dma/rtl.f \
  $(wildcard rtl/dma/chk.f) dv/unit/dma/tb_dma.f

# Verilator stops at the first $error unless given a limit, and we want every mismatch listed.
DMA_ARGS := +verilator+error+limit+10000

$(eval $(call vl_test,dma_basic,tb_dma,$(DMA_FLISTS),$(DMA_ARGS) +test=basic +seed=11,))
$(eval $(call vl_test,dma_full,tb_dma,$(DMA_FLISTS),$(DMA_ARGS) +test=full +seed=12,))
$(eval $(call vl_test,dma_error,tb_dma,$(DMA_FLISTS),$(DMA_ARGS) +test=error +seed=13,))
$(eval $(call vl_test,dma_backpressure,tb_dma,$(DMA_FLISTS),$(DMA_ARGS) +test=backpressure +seed=14,))
$(eval $(call vl_test,dma_reset,tb_dma,$(DMA_FLISTS),$(DMA_ARGS) +test=reset +seed=15,))
$(eval $(call vl_test,dma_random,tb_dma,$(DMA_FLISTS),$(DMA_ARGS) +test=random +seed=16,))
$(eval $(call vl_test,dma_tail,tb_dma,$(DMA_FLISTS),$(DMA_ARGS) +test=tail +seed=17,))

# The reset test again in four states, the DMA starting from random values.
$(eval $(call fourstate_test,dma_reset_4state,tb_dma,$(DMA_FLISTS),+test=reset +seed=15,,pyr_dma))
