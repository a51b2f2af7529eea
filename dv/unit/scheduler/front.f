rtl/channelizer/pyr_chan_pkg.sv
rtl/channelizer/pyr_chan_gain_rom.sv
rtl/channelizer/pyr_chan_agc.sv
rtl/channelizer/pyr_chan_reorder.sv
rtl/channelizer/pyr_chan_reorder_chk.sv
dv/unit/scheduler/tb_sched_front.sv
