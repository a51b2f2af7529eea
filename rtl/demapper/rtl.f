rtl/demapper/pyr_demap_pkg.sv
rtl/demapper/pyr_demap_recip.sv
rtl/demapper/pyr_demap_soft.sv
rtl/demapper/pyr_demap_meas.sv
rtl/demapper/pyr_demap_body.sv
rtl/demapper/pyr_demapper.sv
