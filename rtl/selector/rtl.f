rtl/selector/pyr_burst_loader.sv
rtl/selector/pyr_selector.sv
