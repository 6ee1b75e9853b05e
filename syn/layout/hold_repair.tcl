# Hold repair after the clock tree, with room for more buffers than the repair's
# default cap of 20% of the cells (WME_HOLD_BUFFER_PERCENT). The flow's
# POST_CTS_TCL, for units whose port budgets leave many short paths from inputs
# to registers.
set margin $::env(HOLD_SLACK_MARGIN)
repair_timing -hold -hold_margin $margin -max_buffer_percent $::env(WME_HOLD_BUFFER_PERCENT)
detailed_placement
