# Nearly every output of these units comes straight from a register and needs
# several hold buffers to reach the minimum output delay at the fast corner.
# The repair after the clock tree stops at a fifth of the cell count in
# buffers, so it is run again here without that cap.
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 100 -verbose
log_cmd detailed_placement
