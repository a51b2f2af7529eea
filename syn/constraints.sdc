# Times in ps and loads in fF, the units of the ASAP7 standard-cell libraries.
set clk_period 2778.0

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]

# Room for clock skew and jitter, which synthesis does not see.
set_clock_uncertainty -setup 60.0 [get_clocks clk]
set_clock_uncertainty -hold 15.0 [get_clocks clk]
set_clock_transition 20.0 [get_clocks clk]

# CLOCK TREE INSERTION DELAY
# Every port faces registers of a neighbour on the same clock tree, so the port
# budgets count from a virtual clock that reaches those registers with the
# tree's insertion delay. The figures are the earliest and latest arrivals at
# register clock pins of the loader's tree, from the clock tree stage of
# make pnr-loader at RTL commit fb281f6: 172 to 207 ps at the fast corner and
# 302 to 332 ps at the slow one.
#
# One latency serves both corners, and the timer takes the minimum for every
# early arrival and the maximum for every late one. The fast figures are used
# because hold binds at the fast corner, where they time the inputs and the
# outputs exactly. At the slow corner input hold is then pessimistic and input
# setup optimistic by up to 130 ps. A slow maximum would instead miss output
# hold at the fast corner by that much on every registered output.
#
# The latency is a source latency because the flow marks every clock propagated
# after the clock tree, and a virtual clock's network latency then counts as zero.
set tree_latency_min 172.0
set tree_latency_max 207.0
create_clock -name clk_neighbour -period $clk_period
set_clock_latency -source -min $tree_latency_min [get_clocks clk_neighbour]
set_clock_latency -source -max $tree_latency_max [get_clocks clk_neighbour]
set_clock_uncertainty -setup 60.0 [get_clocks clk_neighbour]
set_clock_uncertainty -hold 15.0 [get_clocks clk_neighbour]

# Until the tree is built the block's own registers take the latest slow-corner
# arrival as an ideal latency, which the propagated clock replaces after the tree.
set_clock_latency 332.0 [get_clocks clk]

# PORT BUDGETS
# Each neighbour takes 30% of the period, and the block keeps the rest. The
# minimum delays stand for the neighbour's clock-to-output time and hold time.
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min 35.0
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min -15.0

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk_neighbour $data_inputs
set_input_delay -min $input_delay_min -clock clk_neighbour $data_inputs
set_output_delay -max $output_delay_max -clock clk_neighbour [all_outputs]
set_output_delay -min $output_delay_min -clock clk_neighbour [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
