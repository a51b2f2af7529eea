# Times in ps and loads in fF, the units of the ASAP7 standard-cell libraries.
set clk_period 2778.0

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]

# Room for clock skew and jitter, which synthesis does not see. The layout's
# hold repair adds a margin to hold_uncertainty on paths to the outputs and
# takes it off again for sign-off (syn/pnr/scenes.tcl).
set setup_uncertainty 60.0
set hold_uncertainty 15.0
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]
set_clock_transition 20.0 [get_clocks clk]

# CLOCK TREE INSERTION DELAY
# Every port faces registers of a neighbour on the same clock tree, so the port
# budgets count from a virtual clock that reaches those registers with the
# tree's insertion delay. The figures are the earliest and latest arrivals at
# register clock pins of the loader's tree, from the clock tree stage of
# make pnr-loader at RTL commit fb281f6.
#
# The timer takes one latency range for every check of a mode, so each corner
# is timed in a mode of its own with its own range. neighbour_corner names the
# corner (WC or BC), and the layout sets it for each mode. Without it the slow
# range holds, which is the one that synthesis, timing the slow corner, needs.
#
# The latency is a source latency because the flow marks every clock propagated
# after the clock tree, and a virtual clock's network latency then counts as zero.
set tree_latency {WC {302.0 332.0} BC {172.0 207.0}}
if {[info exists ::neighbour_corner]} {
  set tree_corner $::neighbour_corner
} else {
  set tree_corner WC
}
set tree_latency_min [lindex [dict get $tree_latency $tree_corner] 0]
set tree_latency_max [lindex [dict get $tree_latency $tree_corner] 1]
create_clock -name clk_neighbour -period $clk_period
set_clock_latency -source -min $tree_latency_min [get_clocks clk_neighbour]
set_clock_latency -source -max $tree_latency_max [get_clocks clk_neighbour]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_neighbour]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_neighbour]

# Until the tree is built the block's own registers take the corner's latest
# arrival as an ideal latency, which the propagated clock replaces after the tree.
set_clock_latency $tree_latency_max [get_clocks clk]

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
