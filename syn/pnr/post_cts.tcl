# Hold is repaired a second time with room for more buffers. Where wide ports
# meet registers directly (the selector and the burst loader), a unit's own
# tree that reaches its registers well before or after the neighbours' range
# of constraints.sdc needs a hold buffer on nearly every such port bit, and the
# first pass stops at its limit of 20% of the instances.
#
# The platform bars every cell of fractional drive, the hold buffers HB1xp67
# to HB4xp67 among them. They are allowed for this pass alone, because HB4xp67
# gives about 2.6 times the delay of BUFx2 for 1.4 times its area.
set hold_cells [get_lib_cells */HB*xp67_ASAP7_75t_*]
unset_dont_use $hold_cells
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
set_dont_use $hold_cells
detailed_placement
