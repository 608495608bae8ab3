# Hold repair after the clock tree for units whose inputs reach registers or
# macros through little logic (the crossbar, the eye histogram and the deskew
# lane). An input may change 100 ps after the edge, while the clock reaches
# the registers 100 to 250 ps late at the slow corner and a macro needs 50 ps
# of hold, so many inputs need a chain of hold buffers. That is more than the
# 20% of the instances that the flow's own repair may add, so we repair again
# with the whole budget and legalize the new buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
