# Synthesis as in synth.tcl, then the worst setup slack of every kept instance:
#   gatesyn tools/synth_units.tcl <the words of synth.tcl> [signals=LIST]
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

# Signals between units (signals=LIST, one row per signal: name, scope, source registers as a
# regular expression over register names without their index, lanes written as LANE/). Each
# row gets the worst setup slack over the output pins of its source registers, which is the
# worst path that starts there. A row whose expression names no register is written as such,
# and the table step fails on it. A search by get_cells -regexp over every cell of the shipped
# build ran out of the script's budget of steps, so we take one pass over the register outputs.
if {[info exists opt(signals)] && $opt(signals) ne ""} {
  set channel [open $opt(signals)]
  set rows [split [read $channel] "\n"]
  close $channel
  set lane_prefix {g_lane\[[0-9]+\]\.u_lane/}
  set names {}
  foreach row $rows {
    set row [string trim $row]
    if {$row eq "" || [string index $row 0] eq "#"} {
      continue
    }
    # Split on blanks, not as a Tcl list, which would take the backslashes of the pattern
    set fields [regexp -all -inline {\S+} $row]
    if {[llength $fields] != 3} {
      error "synth_units.tcl: $opt(signals): expected name, scope and pattern: $row"
    }
    lassign $fields name scope pattern
    if {[string match LANE/* $pattern]} {
      set pattern $lane_prefix[string range $pattern 5 end]
    }
    lappend names $name
    set signal_scope($name) $scope
    set signal_pattern($name) "^(?:${pattern})(?:\\\[\[^/\]*)?\\\$\[^/\]*/\[^/\]+\$"
    set signal_count($name) 0
    set signal_worst($name) 1e30
    set signal_start($name) -
  }

  foreach pin [all_registers -output_pins] {
    set pin_name [get_full_name $pin]
    set slack ""
    foreach name $names {
      if {![regexp $signal_pattern($name) $pin_name]} {
        continue
      }
      incr signal_count($name)
      if {$slack eq ""} {
        set slack [get_property $pin slack_max]
      }
      if {$slack ne "" && $slack < $signal_worst($name)} {
        set signal_worst($name) $slack
        set signal_start($name) $pin_name
      }
    }
  }

  set report [open $opt(out)/signals.txt w]
  puts $report [format "%-20s %-7s %9s %12s  %s" signal scope registers worst_slack start]
  foreach name $names {
    set line [format "%-20s %-7s %9d" $name $signal_scope($name) $signal_count($name)]
    if {$signal_count($name) == 0} {
      puts $report [format "%s %12s  %s" $line none -]
    } elseif {$signal_worst($name) >= 1e29} {
      puts $report [format "%s %12s  %s" $line untimed -]
    } else {
      puts $report [format "%s %12.1f  %s" $line $signal_worst($name) $signal_start($name)]
    }
  }
  close $report
}
