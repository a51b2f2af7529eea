LINT_UNITS += selector:pyr_selector:rtl/common/common.f,rtl/common/sim.f,rtl/selector/deps.f,rtl/selector/rtl.f
LINT_UNITS += loader:pyr_burst_loader:rtl/common/common.f,rtl/common/sim.f,rtl/selector/deps.f,rtl/selector/rtl.f
