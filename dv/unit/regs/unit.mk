LINT_UNITS += regs:pyr_regs:rtl/common/common.f,rtl/common/sim.f,rtl/regs/rtl.f,rtl/regs/chk.f

# BUS-FUNCTIONAL MODELS
$(eval $(call vl_test,bfm_loopback,tb_bfm_loopback,dv/bfm/bfm.f dv/bfm/loopback.f,+verilator+error+limit+1000,))
