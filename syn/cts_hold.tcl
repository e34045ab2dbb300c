# Finish hold repair after the clock tree
# The stock step stops padding at 20% more buffers, which the first layouts
# reached with hold still failing, so we lift the cap here and legalize the
# new buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement
