rtl/regs/pyr_regs_chk.sv
