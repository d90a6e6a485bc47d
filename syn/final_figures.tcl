# worst setup, hold, recovery and removal path of each corner, the area and
# the unrouted nets
set figures $::env(REPORTS_DIR)/6_figures.rpt
set handle [open $figures w]
close $handle

proc figures_section {name} {
  set handle [open $::env(REPORTS_DIR)/6_figures.rpt a]
  puts $handle "\n== $name"
  close $handle
}

# The timer puts the recovery and removal checks of the asynchronous clears
# in a path group of their own, apart from the groups of the clocks, so each
# check is reported from its own groups.
set clock_groups [lmap clock [all_clocks] {get_name $clock}]
foreach corner $::env(CORNERS) {
  foreach {check delay groups} [list setup max $clock_groups hold min $clock_groups \
                                   recovery max asynchronous removal min asynchronous] {
    figures_section "$corner $check"
    report_checks -path_delay $delay -corner $corner -path_group $groups \
      -group_path_count 1 -format full_clock_expanded -digits 2 >> $figures
    figures_section "$corner $check endpoints"
    report_checks -path_delay $delay -corner $corner -path_group $groups \
      -group_path_count 10 -format end -digits 2 >> $figures
  }
}

figures_section "area"
report_design_area >> $figures
figures_section "cell usage"
report_cell_usage >> $figures

# a signal net with two or more pins and no wire was left unrouted
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  incr signal_nets
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
figures_section "routing"
set handle [open $figures a]
puts $handle "signal nets $signal_nets"
puts $handle "unrouted nets $unrouted"
close $handle
