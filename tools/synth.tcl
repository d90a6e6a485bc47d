# Synthesis of one top for one corner, run as: gatesyn tools/synth.tcl KEY VALUE ..
#   top T  filelist F.f  sdc S.sdc  out DIR  libs {L ..}  dont_use {P ..}
#   defines {NAME ..}  params {NAME=VALUE ..}  threads N  reset PORT
#   stages DIR (inner stages, which guide the equivalence check)
#   blackbox {MODULE ..} (left as instances: outputs timed from 0.4 of the
#   period, inputs due at 0.6)
#   estimate {NAME VALUE ..} (figures of set_layout_estimate)
# The file list holds +incdir+DIR lines and one source path a line. Libraries
# are read in the order given: the first sets the units, macros' come last.
# Writes DIR/TOP.v, DIR/cells.rpt, DIR/timing.rpt, DIR/timing_units.rpt (the
# worst path of each unit), DIR/failing.rpt (one line for each of the worst
# 20,000 endpoints that miss), DIR/estimate.rpt and DIR/summary.txt.

array set opt {defines {} params {} dont_use {} threads 1 blackbox {} estimate {}}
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
foreach name $opt(blackbox) { lappend rtl_args -blackbox $name }
# The RTL copies some registers on purpose to cut their fanout (the run cycle's
# copies), so registers equal to others are kept apart.
set_keep_registers
read_rtl {*}$rtl_args $sources
link_design $opt(top)
read_sdc $opt(sdc)
if {$opt(estimate) ne {}} { set_layout_estimate -figures $opt(estimate) }

if {[info exists opt(stages)]} {
  synthesize -stages $opt(stages)
} else {
  synthesize
}

file mkdir $opt(out)
write_netlist $opt(out)/$opt(top).v
report_cell_usage > $opt(out)/cells.rpt
report_checks -path_count 20 > $opt(out)/timing.rpt
report_results > $opt(out)/results.rpt
report_checks -path_count 20000 -slack_max 0 -format end > $opt(out)/failing.rpt

# Units are the instance names under the top (u_x, or u_x in g_y[n]), or
# one level further down when a unit is synthesized alone. For each, the
# worst path to one of its registers or macro pins, in full and as one line.
proc unit_of {name} {
  if {[regexp {^(?:g_[A-Za-z0-9_]+\[[0-9]+\]\.)?(u_[A-Za-z0-9_]+)(?:\.|$)} $name -> unit]} {
    return $unit
  }
  return top
}

proc path_line {file} {
  set fh [open $file]
  set text [read $fh]
  close $fh
  set levels 0
  set endpoint -
  set slack -
  set start -
  regexp -line {^Endpoint (\S+), slack (\S+)} $text -> endpoint slack
  regexp -line {^Startpoint ([^ ,]+)} $text -> start
  foreach line [split $text "\n"] {
    if {[regexp { -> \S+ \(} $line]} { incr levels }
  }
  if {$slack ne "-"} { set slack [format %.1f $slack] }
  return [list $slack $levels $start $endpoint]
}

set units {}
set macros {}
set boxed_units {}
foreach cell [get_cells -quiet -filter {is_macro == true || is_hierarchical == true} *] {
  if {[get_property $cell ref_name] in $opt(blackbox)} {
    lappend boxed_units [unit_of [get_full_name $cell]]
  } else {
    lappend macros $cell
  }
}
foreach cell [concat [all_registers -cells] $macros] {
  dict lappend units [unit_of [get_full_name $cell]] $cell
}
set unit_lines {}
set unit_report [open $opt(out)/timing_units.rpt w]
foreach unit [lsort [dict keys $units]] {
  set ends [get_pins -of_objects [dict get $units $unit]]
  if {$unit eq "top"} { set ends [concat $ends [all_outputs]] }
  set file $opt(out)/timing_unit.tmp
  report_checks -to $ends -path_count 1 > $file
  set fh [open $file]
  puts $unit_report "unit $unit\n[read $fh]"
  close $fh
  lassign [path_line $file] slack levels start endpoint
  if {$slack eq "-"} {
    lappend unit_lines "unit $unit no timed path"
  } else {
    lappend unit_lines "unit $unit slack_ps $slack levels $levels from $start to $endpoint"
  }
  file delete $file
}
close $unit_report
foreach unit [lsort -unique $boxed_units] {
  lappend unit_lines "unit $unit black box"
}

report_checks -path_count 1 > $opt(out)/timing_worst.tmp
lassign [path_line $opt(out)/timing_worst.tmp] worst_slack worst_levels worst_start worst_end
file delete $opt(out)/timing_worst.tmp
if {$worst_slack eq "-"} {
  puts stderr "synth.tcl: no timed path in the timing report"
  exit 1
}

# The synthesis estimate of the layout (wires, clock tree, port buffers),
# the least slack of its latest paths, beside the timing report's.
report_estimate -path_count 1 > $opt(out)/estimate.rpt
set fh [open $opt(out)/estimate.rpt]
set estimate_slack {}
set estimate_path -
foreach line [split [read $fh] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+): .*slack (\S+)$} $line -> from to value]} {
    if {$estimate_slack eq {} || $value < $estimate_slack} {
      set estimate_slack $value
      set estimate_path "from $from to $to"
    }
  }
}
close $fh
if {$estimate_slack eq {}} {
  puts stderr "synth.tcl: no path in the estimate report"
  exit 1
}

set cells [llength [get_cells *]]
set registers [llength [all_registers -cells]]
set area 0.0
foreach cell [get_cells *] {
  set cell_area [get_property $cell area]
  if {$cell_area ne ""} { set area [expr {$area + $cell_area}] }
}
set slack [worst_slack -max]
set fh [open $opt(out)/summary.txt w]
puts $fh "top $opt(top)"
puts $fh "cells $cells"
puts $fh "registers $registers"
puts $fh "macros [llength $macros]"
puts $fh "area_um2 [format %.1f $area]"
puts $fh "worst_slack_ps [format %.1f $slack]"
puts $fh "worst_path levels $worst_levels from $worst_start to $worst_end"
puts $fh "estimate_slack_ps [format %.1f $estimate_slack]"
puts $fh "estimate_path $estimate_path"
foreach line $unit_lines { puts $fh $line }
close $fh
puts "synthesis: $opt(top): $cells cells, [llength $macros] macros, area [format %.1f $area], worst slack [format %.1f $slack] ps"
