# Synthesis and timing with gatesyn:
#   gatesyn tools/synth.tcl top=T files=LIST.f sdc=FILE out=DIR libs="..." dont_use="..." threads=N keep="..."
# Modules named by keep= are built once, with the ports of the text, and reused. stages=DIR
# keeps the stages of the run for an equivalence check. The SDC may source files beside it.
# seed= picks the draw (0 by default). The same inputs, options and seed give the same netlist
# at any thread count, so a table compares only between runs whose inputs.txt match.
# margins="FILE.." gives paths a margin that synthesis builds for and the reports leave out.
# period_share=S builds for that share of the period (1 by default).

array set opt {threads 1 dont_use {} keep {} stages {} seed 0 margins {} period_share {}}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set opt([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach key {top files sdc out libs} {
  if {![info exists opt($key)] || $opt($key) eq ""} {
    error "synth.tcl: $key= is missing"
  }
}

# File list, nested lists included
proc read_list {path} {
  set sources {}
  set channel [open $path]
  set words [regsub -all -line {(//|#).*$} [read $channel] {}]
  close $channel
  set rest [split [string trim $words] " \t\n"]
  while {[llength $rest]} {
    set rest [lassign $rest word]
    if {$word eq ""} {
      continue
    }
    if {$word eq "-f"} {
      set rest [lassign $rest nested]
      lappend sources {*}[read_list $nested]
    } else {
      lappend sources $word
    }
  }
  return $sources
}

file mkdir $opt(out)
set_thread_count $opt(threads)

# Libraries in order: the first sets the units, macros come last
foreach lib $opt(libs) {
  read_liberty $lib
}
if {[llength $opt(dont_use)]} {
  set_dont_use -quiet $opt(dont_use)
}
set_design_rules -same_polarity
if {[llength $opt(keep)]} {
  set_keep_hierarchy -ports {*}$opt(keep)
}

# Margins, one row a margin in ps and the cell patterns of the registers whose incoming paths
# get it, from one or more files. A row that names no register stops the run, because the
# margin would be lost silently.
proc read_margins {paths} {
  set rows {}
  foreach path $paths {
    set channel [open $path]
    foreach line [split [read $channel] "\n"] {
      set line [string trim [regsub {#.*$} $line {}]]
      if {$line eq ""} {
        continue
      }
      set fields [regexp -all -inline {\S+} $line]
      if {[llength $fields] < 2 || ![string is double -strict [lindex $fields 0]]} {
        error "synth.tcl: $path: expected a margin and cell patterns: $line"
      }
      lappend rows $fields
    }
    close $channel
  }
  return $rows
}

proc margin_ends {row} {
  set cells {}
  foreach pattern [lrange $row 1 end] {
    lappend cells {*}[get_cells -quiet $pattern]
  }
  if {![llength $cells]} {
    error "synth.tcl: margin row names no register: $row"
  }
  return $cells
}

read_rtl -top $opt(top) {*}[read_list $opt(files)]
read_sdc -read_dir [file dirname $opt(sdc)] $opt(sdc)

set margin_rows [read_margins $opt(margins)]
foreach row $margin_rows {
  set ends [margin_ends $row]
  set_path_margin [lindex $row 0] -to $ends
  puts "synth.tcl: margin [lindex $row 0] ps on [llength $ends] registers"
}

# period_share= builds for that share of the period, as the aim of the layout estimate. The
# estimate's paths are then needed earlier by the rest, while its closing note, FLOW-040, and the
# reports still count against the clock.
if {$opt(period_share) ne ""} {
  if {![string is double -strict $opt(period_share)] || $opt(period_share) <= 0 ||
      $opt(period_share) > 1} {
    error "synth.tcl: period_share= must be a share above 0 and at most 1: $opt(period_share)"
  }
  set_layout_estimate -figures [list aim $opt(period_share)]
}

if {$opt(stages) ne ""} {
  synthesize -seed $opt(seed) -stages $opt(stages)
} else {
  synthesize -seed $opt(seed)
}

# The reports time every path against the clock. The estimate report and the closing note of
# synthesize keep the margins.
foreach row $margin_rows {
  unset_path_exceptions -to [margin_ends $row]
}

report_results > $opt(out)/results.txt
report_checks -path_count 20 > $opt(out)/timing.txt
report_checks -path_count 200 -format end > $opt(out)/endpoints.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt
report_cell_usage > $opt(out)/cells.txt
report_memories > $opt(out)/memories.txt
report_wns > $opt(out)/wns.txt
report_tns > $opt(out)/tns.txt
write_netlist $opt(out)/$opt(top).v
