# Timing constraints of jtg_top, and of each unit laid out alone: one clock,
# 384 MHz. Times in ps and capacitances in fF, the units of the ASAP7 libraries.

set clk_period 2604
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The fabric's registers launch and capture the ports on clk_i: inputs come
# 30 % into the cycle, outputs must be there 30 % before its end, and the
# fabric holds each input at least 5 % and needs each output held 5 % past
# the edge. A unit laid out alone gets the same budget at its own ports, so a
# path that runs through logic on both sides of a unit boundary is timed in
# full only at the top.
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $io_max $inputs
set_input_delay -clock clk_i -min $io_min $inputs
set_output_delay -clock clk_i -max $io_max [all_outputs]
set_output_delay -clock clk_i -min [expr {-$io_min}] [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]

# The top's rst_ni is asynchronous and reaches only the two registers of the
# reset synchronizer, which resolve its release, so only that path is cut.
# A unit laid out alone takes rst_ni from the synchronizer's output register
# on clk_i, so there it keeps the input delays above and the recovery and
# removal of its asynchronous clears are timed at every corner.
set reset_sync [get_cells -quiet -hierarchical u_reset_sync*]
if {[llength $reset_sync] > 0} {
  set_false_path -from [get_ports rst_ni] -to $reset_sync
}
