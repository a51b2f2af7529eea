dv/unit/stream_out/tb_stream_out.sv
