LINT_UNITS += regs:pyr_regs:rtl/common/common.f,rtl/common/sim.f,rtl/regs/rtl.f,rtl/regs/chk.f
