# Hold repair to the end, after clock tree synthesis
#
# The flow's own repair after clock tree synthesis stops once its buffers
# reach a fifth of the unit's cells. A unit that registers its inputs at once
# needs a hold buffer on nearly every input bit: the SDC's minimum input delay
# is counted from the ideal clock edge, while the capturing registers sit
# behind the unit's propagated clock tree. This pass lets the repair go on to
# the same margin until every hold path is repaired, without giving up setup
# slack, and places the buffers again.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
