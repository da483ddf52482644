# HOLD MARGIN
# The flops behind the C row read outputs sit on a branch of the clock tree about 130 ps
# shorter than the unit's mean, which stands for the neighbours' flops, so these outputs need
# a long minimum path at the fast corner. The flow repairs hold before detailed routing only,
# and each later stage took 46 to 74 ps from the slack that the repair had left, so the unit
# repairs to a margin. A margin of 150 ps stopped clock tree synthesis at the buffer limit,
# because every hold-mux loop of the C read flops then needs buffers too, so it stays at 60 ps.
export HOLD_SLACK_MARGIN = 60
