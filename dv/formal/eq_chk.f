dv/formal/pyr_equalizer_banks_chk.sv
