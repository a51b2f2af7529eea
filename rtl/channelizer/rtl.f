rtl/channelizer/pyr_chan_pkg.sv
rtl/channelizer/pyr_chan_twiddle_rom.sv
rtl/channelizer/pyr_chan_gain_rom.sv
rtl/channelizer/pyr_chan_in_fifo.sv
rtl/channelizer/pyr_chan_seq.sv
rtl/channelizer/pyr_chan_history.sv
rtl/channelizer/pyr_chan_proto.sv
rtl/channelizer/pyr_chan_mac.sv
rtl/channelizer/pyr_chan_fft_stage.sv
rtl/channelizer/pyr_chan_fft_twiddle.sv
rtl/channelizer/pyr_chan_fft.sv
rtl/channelizer/pyr_chan_agc.sv
rtl/channelizer/pyr_chan_reorder.sv
rtl/channelizer/pyr_channelizer.sv
