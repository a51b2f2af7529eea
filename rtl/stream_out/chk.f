rtl/stream_out/pyr_stream_out_chk.sv
