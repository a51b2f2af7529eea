rtl/sync/pyr_derotator_chk.sv
rtl/sync/pyr_sync_load_chk.sv
rtl/sync/pyr_sync_corr_chk.sv
rtl/sync/pyr_sync_decide_chk.sv
rtl/sync/pyr_sync_chk.sv
