# Each corner is timed in a mode of its own, because the port budgets count
# from the neighbours' insertion delay at that corner (constraints.sdc). The
# flow reads this file in every stage once the stage's constraints are in, in
# place of the platform's wire values, which it then reads itself.
#
# The stage's constraints are the slow mode as the last stage wrote it. Only
# whether its clocks are propagated is taken from them, and both modes are read
# again from constraints.sdc, so that no mode can take the other's range.
set propagated_clocks {}
foreach clock [all_clocks] {
  if {[get_property $clock is_propagated]} {
    lappend propagated_clocks [get_name $clock]
  }
}

# MODES
# The first mode named replaces the session's single mode and its constraints.
set constraints [file join [file dirname [file normalize [info script]]] .. constraints.sdc]
foreach corner {WC BC} {
  set ::neighbour_corner $corner
  read_sdc -mode $corner $constraints
  set_mode $corner
  foreach clock $propagated_clocks {
    set_propagated_clock [get_clocks $clock]
  }
}
unset ::neighbour_corner

# OUTPUT HOLD MARGIN
# The repair works on estimated wires, which put a unit's own tree later than
# the extracted one (at BC by 17 ps in the recombination and 47 ps in the
# loader). Between registers the error falls on both ends of a path, but a
# registered output is held against the neighbours' fixed edge, so those paths
# are repaired PORT_HOLD_MARGIN further. signoff.tcl takes the margin off
# before it times the unit.
foreach corner {WC BC} {
  set_mode $corner
  set_clock_uncertainty -hold [expr {$::hold_uncertainty + $::env(PORT_HOLD_MARGIN)}] \
    -from [get_clocks clk] -to [get_clocks clk_neighbour]
}

# SCENES
# The first scene replaces the session's single scene. Each takes the
# libraries of its corner, which the flow has read together.
define_scene WC -mode WC -liberty $::env(WC_LIB_FILES)
define_scene BC -mode BC -liberty $::env(BC_LIB_FILES)

# The flow writes the constraints of the mode of commands after each stage.
# Its reports name each corner from CORNERS, which had to stay unset while the
# libraries were read.
set_mode WC
set ::env(CORNERS) {WC BC}

# The wire values apply to the scenes that exist, so they come last.
source $::env(PLATFORM_DIR)/setRC.tcl
