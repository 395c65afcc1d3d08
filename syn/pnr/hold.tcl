# =============================================================================
# hold.tcl
# Hold repair after the clock tree
# =============================================================================

# The flow's own hold repair stops at 20% added buffers. A unit that registers
# block ports directly needs a chain of delay buffers on every such bit to
# meet the block's early input delay, so the cap is lifted here.
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 100 -verbose

# legalize the new buffers
log_cmd detailed_placement
check_placement -verbose
