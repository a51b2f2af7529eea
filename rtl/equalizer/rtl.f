rtl/equalizer/pyr_eq_pkg.sv
rtl/equalizer/pyr_eq_table.sv
rtl/equalizer/pyr_eq_bmu.sv
rtl/equalizer/pyr_eq_acs.sv
rtl/equalizer/pyr_eq_trellis.sv
rtl/equalizer/pyr_eq_store.sv
rtl/equalizer/pyr_equalizer.sv
