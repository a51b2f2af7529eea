-f rtl/common/common.f
-f rtl/prefilter/rtl.f
-f rtl/combiner/rtl.f
