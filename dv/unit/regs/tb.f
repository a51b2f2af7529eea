dv/unit/regs/regs_model_pkg.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_mon4.sv
dv/unit/regs/tb_regs_mon1.sv
