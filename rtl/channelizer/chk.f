rtl/channelizer/pyr_chan_in_fifo_chk.sv
rtl/channelizer/pyr_chan_seq_chk.sv
rtl/channelizer/pyr_chan_reorder_chk.sv
rtl/channelizer/pyr_channelizer_chk.sv
