# HOLD REPAIR BEHIND THE TREE
# Inputs arrive 40 ps after the ideal clock edge, but the tree reaches the
# registers 100 to 370 ps later, so nearly every path from an input port needs
# delay cells. The flow's own repair stops at 20 % more buffers, which left
# input hold failing, so this pass may add as many as the block needs. It
# keeps the block's setup margin, like the flow's own repair.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 100 -verbose
detailed_placement
check_placement
