dv/ber/ber_core_tap.sv
