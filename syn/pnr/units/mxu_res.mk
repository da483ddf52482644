# HOLD MARGIN
# The flops behind the C row read outputs sit on a branch of the clock tree about 130 ps
# shorter than the unit's mean, which stands for the neighbours' flops, so these outputs need
# a long minimum path at the fast corner. The flow repairs hold before detailed routing only,
# and each later stage took 46 to 74 ps from the slack that the repair had left (a repair to
# 60 ps ended at -4.2 ps), so the unit repairs to 150 ps. Signoff still checks against 0 ps,
# and the outputs keep over 400 ps of setup slack at the slow corner.
export HOLD_SLACK_MARGIN = 150
