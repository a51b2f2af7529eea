LINT_UNITS += regs:pyr_regs:rtl/common/common.f,rtl/common/sim.f,rtl/regs/rtl.f,rtl/regs/chk.f

REGS_FLISTS = rtl/common/common.f rtl/common/sim.f rtl/regs/rtl.f rtl/regs/chk.f \
  dv/bfm/bfm.f dv/unit/regs/tb.f

# Verilator stops at the first $error unless given a limit, and we want every mismatch listed.
REGS_VL_ARGS = +verilator+error+limit+10000

$(eval $(call vl_test,regs_mon4,tb_regs_mon4,$(REGS_FLISTS),$(REGS_VL_ARGS),))
$(eval $(call vl_test,regs_mon1,tb_regs_mon1,$(REGS_FLISTS),$(REGS_VL_ARGS),))
$(eval $(call fourstate_test,regs_mon4_4state,tb_regs_mon4,$(REGS_FLISTS),,,pyr_regs))
$(eval $(call fourstate_test,regs_mon1_4state,tb_regs_mon1,$(REGS_FLISTS),,,pyr_regs))

# BUS-FUNCTIONAL MODELS
$(eval $(call vl_test,bfm_loopback,tb_bfm_loopback,dv/bfm/bfm.f dv/bfm/loopback.f,$(REGS_VL_ARGS),))
$(eval $(call fourstate_test,bfm_loopback_4state,tb_bfm_loopback,dv/bfm/bfm.f dv/bfm/loopback.f,,,))
