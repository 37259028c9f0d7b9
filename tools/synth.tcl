# Synthesis of one build with gatesyn, called by synth.mk
# Words: top filelist sdc outdir threads {libs} {lefs} {dont_use}

lassign $argv top filelist sdc outdir threads libs lefs dont_use

# Sources and +define+ words of a .f list, nested -f lists included
proc read_filelist {path} {
  set sources {}
  set defines {}
  set channel [open $path r]
  set words {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}$line
  }
  close $channel
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      lassign [read_filelist [lindex $words $i]] more_sources more_defines
      lappend sources {*}$more_sources
      lappend defines {*}$more_defines
    } elseif {[string match "+define+*" $word]} {
      foreach define [split [string range $word 8 end] +] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
    } else {
      lappend sources $word
    }
  }
  return [list $sources $defines]
}

set_thread_count $threads

# Libraries, slow corner cells first since they set the time unit
read_liberty {*}$libs
set_dont_use $dont_use
read_lef {*}$lefs

# Design
lassign [read_filelist $filelist] sources defines
set options [list -top $top]
foreach define $defines {
  lappend options -define $define
}
read_rtl {*}$options {*}$sources
set_reset_inputs rst_n
set_design_rules -same_polarity

# Buffer trees stay in the netlist, so its own timing is meaningful
set_layout_estimate -figures {pin_trees 4 hand_over 0}

read_sdc $sdc
set_max_fanout 16 [current_design]

# We build 15% below the period and time the netlist at the real one. Static timing of the
# netlist takes wire loads by fan-out and came out 6 to 14% slower than the layout estimate
# on the longest paths, which the build would otherwise fill to the last picosecond.
set_timing_derate -late 1.15

synthesize

unset_timing_derate

# Netlist and reports
write_netlist $outdir/$top.v
report_results > $outdir/results.rpt
report_checks -path_count 100 -format end > $outdir/endpoints.rpt
report_checks -path_count 20 > $outdir/timing.rpt
report_estimate -path_count 4 > $outdir/estimate.rpt
report_cell_usage > $outdir/area.rpt
report_memories > $outdir/memories.rpt

set summary [open $outdir/summary.txt w]
puts $summary "worst_slack_ps [format %.1f [worst_slack -max]]"
puts $summary "total_negative_slack_ps [format %.1f [total_negative_slack -max]]"
puts $summary "cells [llength [get_cells *]]"
close $summary
