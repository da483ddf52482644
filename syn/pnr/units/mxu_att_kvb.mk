# CLOCK TREE
# The 32 RAM macros of the K and V banks take their clock in clusters of their own. With the
# stock clusters of up to four macro clock pins within 67 um, one leaf buffer drove the clock
# pin of V bank 7's macro over a 466.5 ps routed wire (1,104 ps of slew), so the macro took its
# clock far later than the port clock's latency, and the input paths into its write data missed
# hold at the fast corner. A cluster of at most two pins within 10 um gives each macro a buffer
# of its own for its two clock pins, which sit 0.14 um apart. A cluster size of 1 crashes clock
# tree synthesis. CTS_ARGS replaces the whole argument list, so the two stock options are
# repeated.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 \
  -macro_clustering_max_diameter 10

# HOLD MARGIN
# With those clusters the input paths into the bank macros still start global routing at
# -124.5 ps of hold and the repair ends them at +0.3 ps, with nothing left for detailed routing,
# which moves the macro clock wires. The unit repairs to a margin of 40 ps, as mxu_arr does.
export HOLD_SLACK_MARGIN = 40
