rtl/equalizer/pyr_eq_table_chk.sv
rtl/equalizer/pyr_eq_acs_chk.sv
rtl/equalizer/pyr_eq_trellis_chk.sv
rtl/equalizer/pyr_eq_store_chk.sv
rtl/equalizer/pyr_equalizer_chk.sv
