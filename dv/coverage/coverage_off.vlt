`verilator_config

// Testbenches and bound checkers are not counted, and instrumenting them slows the build:
// with it the DMA testbench's main process grew past 300,000 lines of C++. Cover properties
// in the checkers are still counted.
coverage_off -file "*/dv/*"
coverage_off -file "*_chk.sv"
