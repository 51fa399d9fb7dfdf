# HOLD REPAIR AFTER THE CLOCK TREE
# A unit whose inputs feed many registers directly needs more hold buffers than the flow's own
# repair allows, so a second pass runs with the limit that PNR_HOLD_BUFFER_PERCENT gives.
if {[info exists ::env(PNR_HOLD_BUFFER_PERCENT)] && $::env(PNR_HOLD_BUFFER_PERCENT) ne ""} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
    -max_buffer_percent $::env(PNR_HOLD_BUFFER_PERCENT) -verbose
}
