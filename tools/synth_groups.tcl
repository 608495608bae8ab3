# Synthesis as in synth.tcl, then the worst setup slack of every register group:
#   gatesyn tools/synth_groups.tcl <the words of synth.tcl>
# The Makefile runs it with SYNTH_SCRIPT=tools/synth_groups.tcl. A group is a register's name
# without its index and cell suffix, so values[12] and values[40] fall into one group.

source [file join [file dirname [info script]] synth.tcl]

array set worst {}
array set worst_pin {}
foreach pin [all_registers -data_pins] {
  set slack [get_property $pin slack_max]
  if {$slack eq "" || $slack >= 1e29} {
    continue
  }
  set group [get_full_name $pin]
  regsub {\[.*$} $group {} group
  regsub {\$.*$} $group {} group
  if {![info exists worst($group)] || $slack < $worst($group)} {
    set worst($group) $slack
    set worst_pin($group) $pin
  }
}

set channel [open $opt(out)/groups.txt w]
puts $channel [format "%-24s %12s  %s" group worst_slack endpoint]
foreach group [lsort [array names worst]] {
  puts $channel [format "%-24s %12.1f  %s" $group $worst($group) [get_full_name $worst_pin($group)]]
}
close $channel

set channel [open $opt(out)/group_paths.txt w]
close $channel
foreach group [lsort [array names worst]] {
  report_checks -path_count 1 -to $worst_pin($group) >> $opt(out)/group_paths.txt
}
