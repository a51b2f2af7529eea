-f rtl/common/common.f
-f rtl/regs/rtl.f
-f rtl/channelizer/rtl.f
-f rtl/nco/rtl.f
-f rtl/resampler/rtl.f
-f rtl/scheduler/rtl.f
-f rtl/sync/rtl.f
-f rtl/chanest/rtl.f
-f rtl/selector/rtl.f
-f rtl/prefilter/rtl.f
-f rtl/combiner/rtl.f
-f rtl/equalizer/rtl.f
-f rtl/demapper/rtl.f
-f rtl/dma/rtl.f
rtl/top/pyr_rx_core.sv
rtl/top/pyr_mon4_top.sv
