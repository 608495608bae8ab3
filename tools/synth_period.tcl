# Synthesis as in synth.tcl, but for the shortest period that a build for speed reaches:
#   gatesyn tools/synth_period.tcl <the words of synth.tcl>
# The Makefile runs it with SYNTH_SCRIPT=tools/synth_period.tcl. Input and output delays keep
# their share of the constrained period, and results.txt gives the period found.

set_free_period
source [file join [file dirname [info script]] synth.tcl]
