# Runs before clock tree synthesis, for a unit whose settings file names it.

# The platform estimates a clock wire before routing with an RC well above that of the layers
# that a parent's clock tree takes (M4 to M7). On the tree of mxu_arr_4 the estimate put the
# mean insertion delay at 645 ps (slow corner) against 554 ps on its global route, and the port
# clock keeps the estimate, so every output seemed about 80 ps early at the fast corner. With
# the RC of M5 the estimate is 531 ps, close to the global route. Clocks are ideal before this
# stage and routed after it, so the setting reaches the tree, its measured latency and the
# repair after it.
set_wire_rc -clock -layer M5
