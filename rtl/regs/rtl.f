rtl/regs/pyr_regs_carriers.sv
rtl/regs/pyr_regs_tables.sv
rtl/regs/pyr_regs.sv
