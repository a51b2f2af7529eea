rtl/sync/pyr_sync_pkg.sv
rtl/sync/pyr_derotator.sv
rtl/sync/pyr_sync_load.sv
rtl/sync/pyr_sync_corr.sv
rtl/sync/pyr_sync_decide.sv
rtl/sync/pyr_sync.sv
