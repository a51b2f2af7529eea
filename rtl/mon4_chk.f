-f rtl/common/chk.f
-f rtl/regs/chk.f
-f rtl/channelizer/chk.f
-f rtl/nco/chk.f
-f rtl/resampler/chk.f
-f rtl/scheduler/chk.f
-f rtl/sync/chk.f
-f rtl/chanest/chk.f
-f rtl/prefilter/chk.f
-f rtl/combiner/chk.f
-f rtl/equalizer/chk.f
-f rtl/demapper/chk.f
-f rtl/dma/chk.f
