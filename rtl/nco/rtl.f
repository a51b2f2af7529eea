rtl/nco/pyr_loop_hold.sv
rtl/nco/pyr_nco_sincos_rom.sv
rtl/nco/pyr_nco_sincos.sv
rtl/nco/pyr_nco_derot.sv
rtl/nco/pyr_nco.sv
