# Constraints of ajr_top and of every unit laid out alone. The ASAP7
# libraries count time in picoseconds.

set clk_period 3011.7
set io_max 1000.0
set input_min 100.0
set output_min -100.0

create_clock -name clk -period $clk_period [get_ports clk]

# Every input but the clock, the reset included
set timed_inputs [list]
foreach port [get_ports *] {
  if {[get_property $port direction] eq "input" && [get_name $port] ne "clk"} {
    lappend timed_inputs $port
  }
}
set_input_delay -max $io_max -clock clk $timed_inputs
set_input_delay -min $input_min -clock clk $timed_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
