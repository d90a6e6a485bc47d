# Synthesis of one top for one corner, run as: gatesyn tools/synth.tcl KEY VALUE ..
#   top T  filelist F.f  sdc S.sdc  out DIR  libs {L ..}  dont_use {P ..}
#   defines {NAME ..}  params {NAME=VALUE ..}  threads N  reset PORT
#   stages DIR (inner stages, which guide the equivalence check)
# The file list holds +incdir+DIR lines and one source path a line. Libraries
# are read in the order given: the first sets the units, macros' come last.
# Writes DIR/TOP.v, DIR/cells.rpt, DIR/timing.rpt, DIR/endpoints.rpt (one line
# for each of the worst 5,000 endpoints) and DIR/summary.txt.

array set opt {defines {} params {} dont_use {} threads 1}
array set opt $argv
foreach key {top filelist sdc out libs} {
  if {![info exists opt($key)]} {
    puts stderr "synth.tcl: missing argument '$key'"
    exit 2
  }
}

set sources {}
set includes {}
set fh [open $opt(filelist)]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq ""} continue
  if {[string match "+incdir+*" $line]} {
    lappend includes [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $fh

set_thread_count $opt(threads)
# a register keeps the polarity of the source, so the netlist can be proved
set_design_rules -same_polarity
if {[info exists opt(reset)]} { set_reset_inputs $opt(reset) }
read_liberty -dont_use $opt(dont_use) $opt(libs)

set rtl_args [list -top $opt(top)]
foreach dir $includes { lappend rtl_args -include $dir }
foreach name $opt(defines) { lappend rtl_args -define $name }
foreach pair $opt(params) { lappend rtl_args -parameter $pair }
read_rtl {*}$rtl_args $sources
link_design $opt(top)
read_sdc $opt(sdc)

if {[info exists opt(stages)]} {
  synthesize -stages $opt(stages)
} else {
  synthesize
}

file mkdir $opt(out)
write_netlist $opt(out)/$opt(top).v
report_cell_usage > $opt(out)/cells.rpt
report_checks -path_count 20 > $opt(out)/timing.rpt
report_checks -path_count 5000 -format end > $opt(out)/endpoints.rpt
report_results > $opt(out)/results.rpt

set cells [llength [get_cells *]]
set slack [worst_slack -max]
set fh [open $opt(out)/summary.txt w]
puts $fh "top $opt(top)"
puts $fh "cells $cells"
puts $fh "worst_slack_ps [format %.1f $slack]"
close $fh
puts "synthesis: $opt(top): $cells cells, worst slack [format %.1f $slack] ps"
