rtl/sync/pyr_derotator_chk.sv
