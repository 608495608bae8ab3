# Synthesis as in synth.tcl, then the worst setup slack of every kept instance:
#   gatesyn tools/synth_units.tcl <the words of synth.tcl>
# make synth runs it. Register data pins and output ports are grouped by the first instance of
# their path, kept (u_x/) or flattened (u_x.), and (top) holds the output ports and the registers
# of the top itself. Inside the lanes of ajr_top the group is the lane's unit (u_lane/u_x).

source [file join [file dirname [info script]] synth.tcl]

proc unit_of {pin} {
  set name [get_full_name $pin]
  if {[get_property $pin is_port]} {
    return (top)
  }
  set cell [string range $name 0 [expr {[string last / $name] - 1}]]
  # The units of the lanes are grouped over all lanes, as u_lane/u_x
  if {[regexp {^g_lane\[[0-9]+\][./]u_lane[./](.*)$} $cell -> inside]} {
    if {[regexp {^([^./]+)[./]} $inside -> unit]} {
      return u_lane/$unit
    }
    return u_lane
  }
  if {![regexp {^([^./]+)[./]} $cell -> unit]} {
    return (top)
  }
  return $unit
}

array set worst {}
array set worst_pin {}
set endpoints [concat [all_registers -data_pins] [all_outputs]]
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  if {$slack eq "" || $slack >= 1e29} {
    continue
  }
  set unit [unit_of $pin]
  if {![info exists worst($unit)] || $slack < $worst($unit)} {
    set worst($unit) $slack
    set worst_pin($unit) $pin
  }
}

set channel [open $opt(out)/units.txt w]
puts $channel [format "%-14s %12s  %s" unit worst_slack endpoint]
foreach unit [lsort [array names worst]] {
  puts $channel [format "%-14s %12.1f  %s" $unit $worst($unit) [get_full_name $worst_pin($unit)]]
}
close $channel

# Worst path of each unit. On the shipped build each search takes minutes, so paths=0 leaves
# them out.
if {![info exists opt(paths)] || $opt(paths)} {
  set channel [open $opt(out)/unit_paths.txt w]
  close $channel
  foreach unit [lsort [array names worst]] {
    report_checks -path_count 1 -to $worst_pin($unit) >> $opt(out)/unit_paths.txt
  }
}
