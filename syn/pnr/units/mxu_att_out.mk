# FLOORPLAN
# The 16 output lanes hold 90% of the unit's cell area, so at the stock 40% utilization the
# core was 91,854 um2 for 3,792 um2 of standard cells, and detailed routing ran out of the
# machine's memory at 20.6 GB in its first pass. At 60% the lanes fit with a halo of 4 um,
# which leaves channels of 8 um between them as in mxu_arr, and the core is a third smaller.
# config.mk sets the halo after this file, so it is overridden.
export CORE_UTILIZATION = 60
override export MACRO_PLACE_HALO = 4 4
