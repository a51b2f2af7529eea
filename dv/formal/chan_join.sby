[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
bmc: mode bmc
bmc: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices
bmc: smtbmc yices

[script]
read_slang pyr_pkg.sv pyr_chan_pkg.sv pyr_fifo.sv pyr_ram_1r1w.sv pyr_macro_model_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv pyr_chan_in_fifo.sv pyr_chan_join_formal.sv --top pyr_chan_join_formal
prep -top pyr_chan_join_formal
# The planted runs search for a trace from reset to a broken property, without the invariants.
bmc: chformal -remove c:h_* c:*.h_* %u

[files]
../../rtl/common/pyr_pkg.sv
../../rtl/channelizer/pyr_chan_pkg.sv
../../rtl/common/sim/pyr_macro_model_1r1w.sv
../../rtl/common/sim/fakeregfile_32x46.sv
../../rtl/common/sim/fakeregfile_64x64.sv
../../rtl/common/pyr_ram_1r1w.sv
../../rtl/common/pyr_fifo.sv
../../rtl/channelizer/pyr_chan_in_fifo.sv
pyr_chan_join_formal.sv
