rtl/stream_out/pyr_stream_out_chk.sv
rtl/stream_out/pyr_stream_out_order_chk.sv
