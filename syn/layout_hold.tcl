# Hold repair after the clock tree for units whose inputs feed registers
# through little logic across a large core (the crossbar and the eye
# histogram). An input arrives 100 ps after the ideal edge, while the clock
# reaches the registers about 250 ps late at the slow corner, so nearly every
# input needs a chain of hold buffers. That is more than the 20% of the
# instances that the flow's own repair may add, so we repair again with a
# larger budget and legalize the new buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 150 -verbose
detailed_placement
check_placement -verbose
