rtl/sync/pyr_sync_pkg.sv
rtl/sync/pyr_derotator.sv
rtl/nco/pyr_nco_sincos_rom.sv
rtl/nco/pyr_nco_sincos.sv
