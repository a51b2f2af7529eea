rtl/sync/pyr_sync_pkg.sv
rtl/sync/pyr_derotator.sv
rtl/sync/pyr_derotator_chk.sv
dv/unit/sync/tb_derotator.sv
