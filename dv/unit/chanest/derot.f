rtl/sync/pyr_sync_pkg.sv
rtl/sync/pyr_derotator.sv
