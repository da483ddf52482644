# UNIT AND SIZE
# MXU_UNIT names the unit to lay out and MXU_SIZE the array size (ROWS = COLS).
MXU_UNIT ?= mxu_csr
MXU_SIZE ?= 4
MXU_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

# BLOCK
# The attention engine's units (mxu_att_*) take the engine's file list and constraints, and
# are laid out at full size.
MXU_BLOCK := $(if $(filter mxu_att_%,$(MXU_UNIT)),att,mxu)
MXU_LEAF_UNITS := mxu_pe mxu_res_lane mxu_att_qk_cell mxu_att_pv_lane mxu_att_out_lane

export PLATFORM         = asap7
export DESIGN_NAME      = $(MXU_UNIT)
# The leaves and the engine's units take no size, so their runs are named by the unit alone.
ifneq ($(filter $(MXU_UNIT),$(MXU_LEAF_UNITS)),)
  export DESIGN_NICKNAME = $(MXU_UNIT)
  # A leaf routes no signal above M4, so its abstract leaves M5 to M7 to the parent. The
  # clock also takes M3, because M4 alone runs in one direction only. The top and bottom
  # pins go on M3 for the same reason.
  export MAX_ROUTING_LAYER     = M4
  export MIN_CLK_ROUTING_LAYER = M3
  export IO_PLACER_V           = M3
  export PDN_TCL               = $(MXU_ROOT)/syn/pnr/pdn_leaf.tcl
else ifeq ($(MXU_BLOCK),att)
  export DESIGN_NICKNAME = $(MXU_UNIT)
else
  export DESIGN_NICKNAME = $(MXU_UNIT)_$(MXU_SIZE)
endif

# SOURCES
# The synthesis file list, with the RAM and clock-gate wrappers that map onto ASAP7 cells.
# A unit reads only the files under its own top (slang trims the rest), so that a change to
# another unit leaves its layout record current.
ifeq ($(MXU_BLOCK),att)
  MXU_SOURCES := $(shell cd $(MXU_ROOT) && sed -e 's|^rtl/mxu_ram_1r1w.sv$$|syn/synth/mxu_ram_1r1w.sv|' \
    -e 's|^rtl/mxu_clkgate.sv$$|syn/synth/mxu_clkgate.sv|' rtl/mxu_att.f)
  export SDC_FILE = $(MXU_ROOT)/syn/mxu_att.sdc
else
  MXU_SOURCES := $(shell cd $(MXU_ROOT) && \
    awk '/^-f /{ while ((getline line < $$2) > 0) print line; next } { print }' syn/synth/mxu_syn.f | \
    grep -vx -e rtl/mxu_ram_1r1w.sv -e rtl/mxu_clkgate.sv)
  export SDC_FILE = $(MXU_ROOT)/syn/mxu.sdc
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# UNIT PARAMETERS
# Each unit takes only the size parameters it declares.
MXU_PARAMS_mxu_pe       = LANES 4
MXU_PARAMS_mxu_res_lane =
MXU_PARAMS_mxu_seq      = ROWS $(MXU_SIZE)
MXU_PARAMS_mxu_ldst     = ROWS $(MXU_SIZE) LANES 4
MXU_PARAMS_mxu_trf      = ROWS $(MXU_SIZE) LANES 4
MXU_PARAMS_mxu_unpk     = ROWS $(MXU_SIZE) COLS $(MXU_SIZE) LANES 4
MXU_PARAMS_mxu_csr      = ROWS $(MXU_SIZE) COLS $(MXU_SIZE) LANES 4
MXU_PARAMS_mxu_arr      = ROWS $(MXU_SIZE) COLS $(MXU_SIZE) LANES 4
MXU_PARAMS_mxu_res      = ROWS $(MXU_SIZE) COLS $(MXU_SIZE)
export VERILOG_TOP_PARAMS = $(MXU_PARAMS_$(MXU_UNIT))

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# A leaf abstract has a model per corner, so the fast corner swaps in its BC model.
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(subst _WC.lib,_BC.lib,$(ADDITIONAL_LIBS))

# PINS
# The leaves and the array put each bus on the edge that faces it (syn/pnr/pins.tcl). The
# array's B operands come in at the top, so the broadcast into the far row runs down one
# column and not across the core.
ifneq ($(filter $(MXU_UNIT),mxu_pe mxu_res_lane mxu_arr mxu_res),)
  export PRE_IO_PLACEMENT_TCL = $(MXU_ROOT)/syn/pnr/pins.tcl
endif

# FLOORPLAN AND PLACEMENT
# A leaf has three signal layers, so its cells are spread thinner.
ifneq ($(filter $(MXU_UNIT),$(MXU_LEAF_UNITS)),)
  MXU_UTILIZATION_$(MXU_UNIT) = 35
  MXU_DENSITY_$(MXU_UNIT)     = 0.45
endif
# mxu_arr and mxu_res take their die from their grid of leaves (LEAF GRID below).
ifeq ($(filter $(MXU_UNIT),mxu_arr mxu_res),)
  export CORE_UTILIZATION ?= $(or $(MXU_UTILIZATION_$(MXU_UNIT)),40)
endif
export PLACE_DENSITY    ?= $(or $(MXU_DENSITY_$(MXU_UNIT)),0.60)

# Layout shares the machine with simulation builds, so it takes at most MXU_CORES cores.
MXU_CORES ?= 4
export NUM_CORES := $(shell n=$$(nproc); [ $$n -gt $(MXU_CORES) ] && n=$(MXU_CORES); echo $$n)

# PRE-PLACEMENT TIMING
# The reset net is one unbuffered driver until placement, so floorplan repair times data pins only.
export PRE_FLOORPLAN_TCL  = $(MXU_ROOT)/syn/pnr/reset_false.tcl
export POST_FLOORPLAN_TCL = $(MXU_ROOT)/syn/pnr/reset_timed.tcl

# UNIT SETTINGS
# A setting of one unit alone goes in its own file under syn/pnr/units, which only the digest
# of that unit covers, so a change there leaves the layout records of the other units current.
-include $(MXU_ROOT)/syn/pnr/units/$(MXU_UNIT).mk

# PORT CLOCK LATENCY
# After the clock tree is built, the hook sets the unit's own mean insertion delay on the
# port clock and then runs the repair that the stock stage would have run before it.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(MXU_ROOT)/syn/pnr/port_latency.tcl

# MACROS
# The input tiles sit in register-file macros, and the repeated leaves come in as the
# abstracts of their own runs under MXU_MACRO_HOME.
MXU_MACRO_HOME ?= $(MXU_ROOT)/build/pnr
MXU_LEAVES_mxu_arr     = mxu_pe
MXU_LEAVES_mxu_res     = mxu_res_lane
MXU_LEAVES_mxu_att_qk  = mxu_att_qk_cell
MXU_LEAVES_mxu_att_pv  = mxu_att_pv_lane
MXU_LEAVES_mxu_att_out = mxu_att_out_lane
MXU_LEAVES := $(MXU_LEAVES_$(MXU_UNIT))
MXU_LEAF_FILES_mxu_pe           = rtl/mxu_fpal.sv rtl/mxu_pe.sv
MXU_LEAF_FILES_mxu_res_lane     = rtl/mxu_res_lane.sv
MXU_LEAF_FILES_mxu_att_qk_cell  = rtl/mxu_att_qk_cell.sv
MXU_LEAF_FILES_mxu_att_pv_lane  = rtl/mxu_att_pv_lane.sv
MXU_LEAF_FILES_mxu_att_out_lane = rtl/mxu_att_out_lane.sv

MXU_RAMS_mxu_trf     = fakeregfile_32x46 fakeregfile_128x64
MXU_RAMS_mxu_att_kvb = fakeregfile_128x64
MXU_RAMS_mxu_att_pv  = fakeregfile_128x64
MXU_RAMS := $(MXU_RAMS_$(MXU_UNIT))
ifneq ($(MXU_RAMS),)
  export ADDITIONAL_LEFS += $(foreach ram,$(MXU_RAMS),$(PLATFORM_DIR)/lef/$(ram).lef)
  export ADDITIONAL_LIBS += $(foreach ram,$(MXU_RAMS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
endif
ifneq ($(MXU_LEAVES),)
  # The leaf sources are left out, so the elaborator binds each leaf instance to the cell
  # of the leaf timing model. It warns that LANES is not a parameter of that cell, which is
  # harmless because the leaf was laid out at the same LANES.
  MXU_SOURCES := $(filter-out $(foreach leaf,$(MXU_LEAVES),$(MXU_LEAF_FILES_$(leaf))),$(MXU_SOURCES))
  MXU_LEAF_RESULTS = $(MXU_MACRO_HOME)/$(1)/results/asap7/$(1)/base
  export ADDITIONAL_LEFS += $(foreach leaf,$(MXU_LEAVES),$(call MXU_LEAF_RESULTS,$(leaf))/$(leaf).lef)
  export ADDITIONAL_LIBS += $(foreach leaf,$(MXU_LEAVES),$(call MXU_LEAF_RESULTS,$(leaf))/$(leaf)_WC.lib)
  export ADDITIONAL_GDS  += $(foreach leaf,$(MXU_LEAVES),$(call MXU_LEAF_RESULTS,$(leaf))/6_final.gds)
  export PDN_TCL = $(MXU_ROOT)/syn/pnr/pdn_leaves.tcl
endif

# The unknown cells of the leaf models and the RAM and clock-gate wrappers are errors to slang,
# which still writes the files that the top reaches.
MXU_UNIT_SOURCES := $(shell cd $(MXU_ROOT) && slang -q --top $(MXU_UNIT) $(MXU_SOURCES) \
  --depfile-trim --Mmodule /dev/stdout 2>/dev/null | grep -v '^Build failed')
ifeq ($(filter rtl/$(MXU_UNIT).sv,$(MXU_UNIT_SOURCES)),)
  $(error no file list for $(MXU_UNIT) from slang)
endif
export VERILOG_FILES = $(addprefix $(MXU_ROOT)/,$(MXU_UNIT_SOURCES))
# Files that the sources include, for the digest of the layout record.
MXU_UNIT_INCLUDES := $(shell cd $(MXU_ROOT) && slang -q --top $(MXU_UNIT) $(MXU_SOURCES) \
  --depfile-trim --Minclude /dev/stdout 2>/dev/null | grep -v '^Build failed')

ifneq ($(MXU_RAMS)$(MXU_LEAVES),)
  export MACRO_PLACE_HALO = 2 2
  export GDS_ALLOW_EMPTY  = fake.*
endif
ifneq ($(MXU_LEAVES),)
  # The parent places its own cells between the leaves (the drain registers and muxes in
  # mxu_arr, the C tiles in mxu_res), so the halo leaves a channel of 16 um.
  export MACRO_PLACE_HALO = 8 8
endif

# LEAF GRID
# mxu_arr and mxu_res place their leaves on a grid (syn/pnr/grid.tcl) with a channel of
# MXU_GRID_GAP between neighbours for the parent's own cells and repeaters, and take their die
# from it plus a margin for the pins. mxu_res opens a band of MXU_GRID_BAND between its two
# halves for the C tiles, so that its standard-cell rows cover little more than its cells. The
# pitch is rounded up to the steps of the grid script, and one more step on each axis leaves
# room for rounding the first origin.
ifneq ($(filter $(MXU_UNIT),mxu_arr mxu_res),)
  MXU_GRID_GAP    ?= 8
  MXU_GRID_MARGIN_mxu_arr = 10
  MXU_GRID_MARGIN_mxu_res = 2
  MXU_GRID_MARGIN ?= $(MXU_GRID_MARGIN_$(MXU_UNIT))
  MXU_GRID_BAND_mxu_arr = 0
  MXU_GRID_BAND_mxu_res = 30
  MXU_GRID_BAND ?= $(MXU_GRID_BAND_$(MXU_UNIT))
  MXU_GRID_ROWS_mxu_arr = $(MXU_SIZE)
  MXU_GRID_ROWS_mxu_res = $(MXU_SIZE)/2
  MXU_LEAF_SIZE := $(shell awk '/^ *SIZE /{ print $$2, $$4; exit }' \
    $(call MXU_LEAF_RESULTS,$(MXU_LEAVES))/$(MXU_LEAVES).lef 2>/dev/null)
  MXU_GRID_CORE := $(shell echo $(MXU_LEAF_SIZE) | awk '{ \
    x = 0.108 * int(($$1 + $(MXU_GRID_GAP)) / 0.108 + 0.999); \
    y = 2.16 * int(($$2 + $(MXU_GRID_GAP)) / 2.16 + 0.999); \
    printf "%.3f %.3f", $(MXU_SIZE) * x + 0.108, \
      ($(MXU_GRID_ROWS_$(MXU_UNIT))) * y + 2.16 * int($(MXU_GRID_BAND) / 2.16 + 0.999) + 2.16 }')
  export DIE_AREA  = 0 0 $(shell echo $(MXU_GRID_CORE) | awk '{ printf "%.3f %.3f", \
    $$1 + 2 * $(MXU_GRID_MARGIN), $$2 + 2 * $(MXU_GRID_MARGIN) }')
  export CORE_AREA = $(MXU_GRID_MARGIN) $(MXU_GRID_MARGIN) $(shell echo $(MXU_GRID_CORE) | awk \
    '{ printf "%.3f %.3f", $$1 + $(MXU_GRID_MARGIN), $$2 + $(MXU_GRID_MARGIN) }')
  export MXU_GRID_GAP MXU_GRID_BAND
  export MACRO_PLACEMENT_TCL = $(MXU_ROOT)/syn/pnr/grid.tcl
  export MACRO_PLACE_HALO    = 2 2
endif

# ARRAY OPERANDS
# After global placement each operand register of mxu_arr moves to the middle of its line
# (syn/pnr/arr_registers.tcl). The top edge takes the B operands and half of the drain buses,
# more pins than one layer holds, so the vertical pins use M5 and M7.
ifeq ($(MXU_UNIT),mxu_arr)
  export POST_GLOBAL_PLACE_TCL = $(MXU_ROOT)/syn/pnr/arr_registers.tcl
  export IO_PLACER_V           = M5 M7
endif

# At full size the array's cells sit in 4 um channels between 256 leaves, and the cell
# inflation of the routability and timing modes of global placement stopped it converging,
# so it places by wirelength alone and the repair after placement buffers the long nets.
ifeq ($(MXU_UNIT)_$(MXU_SIZE),mxu_arr_16)
  export GPL_ROUTABILITY_DRIVEN = 0
  export GPL_TIMING_DRIVEN      = 0
endif
