rtl/nco/pyr_nco_sincos_rom.sv
rtl/nco/pyr_nco_sincos.sv
-f rtl/chanest/rtl.f
-f rtl/chanest/chk.f
-GWithEst=1
