# Hold is repaired a second time with room for more buffers. A unit whose
# wide input ports feed registers directly (the selector has 4,481 port bits)
# sees a clock tree of some 270 ps against an input hold budget of 35 ps, and
# the first pass stops at its limit of 20% of the instances.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
