rtl/sync/pyr_sync_pkg.sv
