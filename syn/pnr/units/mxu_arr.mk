# CLOCK WIRE ESTIMATE
# The port clock takes the mean insertion delay measured after clock tree synthesis, before any
# clock wire is routed. The platform's clock wire RC put it 91 ps above the global route at the
# slow corner (80 ps at the fast corner), and the repair after global routing then needed more
# than 3,393 hold buffers on the drain outputs, the most it may insert, to cover that gap. The
# estimate takes the RC of M5 instead (syn/pnr/rc_clock_m5.tcl).
export PRE_CTS_TCL = $(MXU_ROOT)/syn/pnr/rc_clock_m5.tcl

# HOLD MARGIN
# The leaves take their clock from a tree of their own, which clock tree synthesis builds early
# by the leaves' insertion delay, so a path between a leaf and a register of the array has no
# common tree below the root. The unit repairs to a margin of 40 ps, below the 60 ps that
# mxu_res takes.
export HOLD_SLACK_MARGIN = 40

# OUTPUT HOLD
# Detailed routing speeds up the clock tree once more after the last repair, so the outputs are
# repaired after global routing against a minimum output delay lower by 60 ps
# (syn/pnr/port_hold.tcl), as in mxu_res.
export MXU_HOLD_PORTS        = o_*
export MXU_HOLD_EXTRA        = 60
export PRE_GLOBAL_ROUTE_TCL  = $(MXU_ROOT)/syn/pnr/port_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(MXU_ROOT)/syn/pnr/port_hold_restore.tcl
