# CLOCK TREE
# The C tile flops sit in a band about 200 um wide and 25 um high between the two rows of
# lanes. With the default clusters the tree ends after three levels whose last nets run up to
# 134 um along the band, so the flops at its ends took their clock 130 ps after those near the
# middle. Smaller clusters add a fourth level and cut that spread at the port flops from 116 ps
# to 30 ps. CTS_ARGS replaces the whole argument list, so the two stock options are repeated.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -sink_clustering_size 10 \
  -sink_clustering_max_diameter 20

# HOLD MARGIN
# A margin of 150 ps stopped clock tree synthesis at the buffer limit, because every hold-mux
# loop of the C read flops then needs buffers too, so the unit repairs to 60 ps.
export HOLD_SLACK_MARGIN = 60

# C ROW READ HOLD
# The routed clock tree is about 85 ps faster at the fast corner than its estimate on
# placement parasitics, from which the port clock takes its latency, so the C row read
# outputs are repaired after global routing against a minimum output delay lower by 60 ps
# (syn/pnr/port_hold.tcl).
export MXU_HOLD_PORTS        = o_crow_rd_data*
export MXU_HOLD_EXTRA        = 60
export PRE_GLOBAL_ROUTE_TCL  = $(MXU_ROOT)/syn/pnr/port_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(MXU_ROOT)/syn/pnr/port_hold_restore.tcl
