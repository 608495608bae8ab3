# Constraints of ajr_top, its small builds and every unit laid out alone. The
# ASAP7 libraries count time in picoseconds.

set clk_period 3011.7
set io_max 1000.0

# The block's ports follow the interface chapter, where an input changes at
# least 0.1 ns after the edge at clk and an output's receiver needs 0.1 ns of
# hold. The layout of a unit alone sets AJR_MIN_DELAYS to neighbours
# (syn/config.mk).
set min_delays interface
if {[info exists ::env(AJR_MIN_DELAYS)]} {
  set min_delays $::env(AJR_MIN_DELAYS)
}
set interface_input_min 100.0
set interface_output_min -100.0

# Smallest clock-to-output of any register of the kit, that of
# DFFHQNx1_ASAP7_75t_R at the fast corner (32.2 ps). It is used at the slow
# corner too, where the register takes about twice as long.
set neighbour_input_min 30.0

# Largest hold time of a rising-edge register at the fast corner (31.7 to
# 34.6 ps in the tables). A macro or a slow-corner register with a longer
# hold is left to the receiving unit's own input check, because either check
# alone keeps a path between two units clear of hold.
set neighbour_output_min -35.0

create_clock -name clk -period $clk_period [get_ports clk]

# Clock uncertainty. The PHY may shorten a beat by the phase code's largest
# step (4 codes of 1/64 UI, 1.18 ps, and the period above is already 0.06 ps
# under 160 UI) and by the period jitter that the interface chapter allows at
# the clk pin (10 ps). Our own tree adds jitter from supply noise between two
# edges, for which we allow 2% of the one-lane top's insertion delay at the
# slow corner (about 500 ps). Hold compares one edge with itself, so only the
# tree's noise below the split of launch and capture counts there, and we
# take half the tree's figure.
set code_step 1.2
set phy_period_jitter 10.0
set tree_jitter 10.0
set_clock_uncertainty -setup [expr {$code_step + $phy_period_jitter + $tree_jitter}] [get_clocks clk]
set_clock_uncertainty -hold [expr {$tree_jitter / 2}] [get_clocks clk]

# Every input but the clock, the reset included
set timed_inputs [list]
foreach port [get_ports *] {
  if {[get_property $port direction] eq "input" && [get_name $port] ne "clk"} {
    lappend timed_inputs $port
  }
}

# The maximum delays count from the ideal edge of clk, as the budgets of the
# design chapter do
set_input_delay -max $io_max -clock clk $timed_inputs
set_output_delay -max $io_max -clock clk [all_outputs]

if {$min_delays eq "interface"} {
  set_input_delay -min $interface_input_min -clock clk -add_delay $timed_inputs
  set_output_delay -min $interface_output_min -clock clk -add_delay [all_outputs]
} elseif {$min_delays eq "neighbours"} {
  # A neighbouring unit's registers hang on the same tree, so their clock
  # arrives about when it reaches this unit's own registers, at every corner.
  # The minimum delays therefore count from the clock's arrival at one
  # register of the unit, the first by name. A virtual clock cannot stand in
  # for it, because its latency is one number for all corners, while the
  # tree reaches the registers far later at the slow corner than at the fast
  # one.
  set clock_pins [list]
  foreach pin [all_registers -clock_pins] {
    lappend clock_pins [get_full_name $pin]
  }
  if {![llength $clock_pins]} {
    error "no register clock pin to time the minimum port delays from"
  }
  set reference_pin [get_pins [lindex [lsort $clock_pins] 0]]
  set_input_delay -min $neighbour_input_min -clock clk -reference_pin $reference_pin -add_delay \
    $timed_inputs
  set_output_delay -min $neighbour_output_min -clock clk -reference_pin $reference_pin -add_delay \
    [all_outputs]
} else {
  error "min_delays is $min_delays, not interface or neighbours"
}
