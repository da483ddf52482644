# HOLD MARGIN
# The leaves take their clock from a tree of their own, which clock tree synthesis builds
# early by the leaves' insertion delay. On routed wires it speeds up more than the tree of the
# array's own flops, so a path from a leaf output into a drain register loses hold after the
# last repair. The unit repairs to a margin of 40 ps, below the 60 ps that mxu_res takes with
# the same hold-mux loops.
export HOLD_SLACK_MARGIN = 40

# OUTPUT HOLD
# The routed clock tree is faster than its estimate on placement parasitics, from which the
# port clock takes its latency, so the outputs are repaired after global routing against a
# minimum output delay lower by 60 ps (syn/pnr/port_hold.tcl), as in mxu_res.
export MXU_HOLD_PORTS        = o_*
export MXU_HOLD_EXTRA        = 60
export PRE_GLOBAL_ROUTE_TCL  = $(MXU_ROOT)/syn/pnr/port_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(MXU_ROOT)/syn/pnr/port_hold_restore.tcl
