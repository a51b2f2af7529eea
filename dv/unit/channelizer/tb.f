dv/unit/channelizer/tb_channelizer.sv
dv/unit/channelizer/tb_channelizer_mon4.sv
dv/unit/channelizer/tb_channelizer_mon1.sv
