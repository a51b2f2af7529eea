rtl/demapper/pyr_demap_body_chk.sv
rtl/demapper/pyr_demap_meas_chk.sv
rtl/demapper/pyr_demapper_chk.sv
