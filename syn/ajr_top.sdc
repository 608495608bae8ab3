# Constraints of ajr_top. The ASAP7 libraries count time in picoseconds.

set clk_period 3011.7
set io_max 1000.0
set input_min 100.0
set output_min -100.0

create_clock -name clk -period $clk_period [get_ports clk]

# Data ports only. rst_n gets no input delay, and every path from it is false
# until the clock tree is built, because the reset is not buffered before
# placement and would show a fan-out delay that layout removes.
set data_inputs [list]
foreach port [get_ports *] {
  set name [get_name $port]
  if {[get_property $port direction] eq "input" && $name ne "clk" && $name ne "rst_n"} {
    lappend data_inputs $port
  }
}
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_false_path -from [get_ports rst_n]
