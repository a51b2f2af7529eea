rtl/stream_out/pyr_stream_out.sv
