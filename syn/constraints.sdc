# Times in ps and loads in fF, the units of the ASAP7 standard-cell libraries.
set clk_period 2778.0

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]

# Room for clock skew and jitter, which synthesis does not see.
set_clock_uncertainty -setup 60.0 [get_clocks clk]
set_clock_uncertainty -hold 15.0 [get_clocks clk]
set_clock_transition 20.0 [get_clocks clk]

# PORT BUDGETS
# Every port faces registered logic on the same clock. Each neighbour takes 30%
# of the period, and the block keeps the rest. The minimum delays stand for the
# neighbour's clock-to-output time and hold time.
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min 35.0
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min -15.0

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
