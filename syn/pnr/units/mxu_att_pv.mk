# LANE TILES
# The 16 lanes sit on a 4 x 4 grid (syn/pnr/pv_place.tcl). Each tile holds one lane with the
# column of its two O bank RAMs beside it, MXU_PV_RAM_GAP from the lane, and a channel of
# MXU_PV_GAP to the next tile for the unit's own cells. The die follows from the tiles, a
# channel around them and a margin for the pins, so CORE_UTILIZATION is cleared. The pitch is
# rounded up to the steps of the placement script, and one more step on each axis leaves room
# for rounding the first origin.
MXU_PV_GAP     = 10
MXU_PV_RAM_GAP = 6
MXU_PV_MARGIN  = 6
override CORE_UTILIZATION =

MXU_PV_LANE_LEF = $(MXU_MACRO_HOME)/mxu_att_pv_lane/results/asap7/mxu_att_pv_lane/base/mxu_att_pv_lane.lef
MXU_PV_SIZE = $(shell awk '/^ *SIZE /{ print $$2, $$4; exit }' $(1) 2>/dev/null)
MXU_PV_CORE = $(shell echo $(call MXU_PV_SIZE,$(MXU_PV_LANE_LEF)) \
  $(call MXU_PV_SIZE,$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef) | awk '{ \
    x = 0.108 * int(($$1 + $(MXU_PV_RAM_GAP) + $$3 + $(MXU_PV_GAP)) / 0.108 + 0.999); \
    y = 2.16 * int(($$2 + $(MXU_PV_GAP)) / 2.16 + 0.999); \
    printf "%.3f %.3f", 4 * x + 0.108 * int($(MXU_PV_GAP) / 0.108 + 0.999) + 0.108, \
      4 * y + 2.16 * int($(MXU_PV_GAP) / 2.16 + 0.999) + 2.16 }')
export DIE_AREA  = 0 0 $(shell echo $(MXU_PV_CORE) | awk '{ printf "%.3f %.3f", \
  $$1 + 2 * $(MXU_PV_MARGIN), $$2 + 2 * $(MXU_PV_MARGIN) }')
export CORE_AREA = $(MXU_PV_MARGIN) $(MXU_PV_MARGIN) $(shell echo $(MXU_PV_CORE) | awk \
  '{ printf "%.3f %.3f", $$1 + $(MXU_PV_MARGIN), $$2 + $(MXU_PV_MARGIN) }')
export MXU_PV_GAP MXU_PV_RAM_GAP
export MACRO_PLACEMENT_TCL = $(MXU_ROOT)/syn/pnr/pv_place.tcl

# CLOCK WIRE ESTIMATE
# The gated trees of the fill buffer and the lane V registers span the die, and with the
# platform's clock wire RC the mean insertion delay came out at 1,235 ps (slow corner), about
# 220 ps above the global route of the same tree. The port clock keeps the estimate, so the
# repair after global routing had to delay outputs and fill registers by up to 81 ps, one
# buffer at a time (2,248 buffers in 39 min). As in mxu_arr, the estimate takes the RC of M5
# (syn/pnr/rc_clock_m5.tcl), which left 14 ps to repair there.
export PRE_CTS_TCL = $(MXU_ROOT)/syn/pnr/rc_clock_m5.tcl

# HOLD MARGIN
# The incremental route after the last repair moves hold at a few fill and lane V registers
# by a fraction of a picosecond, which a repair to 0 ps leaves below zero, so the unit
# repairs to a margin of 20 ps.
export HOLD_SLACK_MARGIN = 20
