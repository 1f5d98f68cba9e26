export PLATFORM = asap7
export DESIGN_NAME ?= ks_dispatcher
export WORK_HOME ?= $(CURDIR)/build/pnr

# the netlist of make synth-unit, and the same constraints
export SYNTH_NETLIST_FILES = $(CURDIR)/build/syn/$(DESIGN_NAME)/$(DESIGN_NAME).v
export SDC_FILE = $(CURDIR)/syn/ks.sdc

# setup at the slow corner, hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros of the large build
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x256.lib \
                         $(LIB_DIR)/fakeram7_2048x39.lib \
                         $(LIB_DIR)/fakeregfile_128x64.lib \
                         $(LIB_DIR)/fakeregfile_32x46.lib
export MACRO_PLACE_HALO = 2 2

# own straps over each macro, one on its pin edge
export PDN_TCL = $(CURDIR)/syn/pdn.tcl

# The two macros of the slot allocator are set in a grid, as the macro placer stacks them 0.3 um
# apart with the ends of their pin edges facing, where the router leaves violations at the pins.
# So are the 12 of the calibration unit, between which the macro placer left a rail segment that
# no strap reached.
ifneq ($(filter ks_slot_alloc ks_calib,$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL = $(CURDIR)/syn/macro_grid.tcl
endif

# The macro placer packed the spine's ten macros 2.9 um apart, and the router left violations at
# the pins in that gap, so they are set in the grid as well.
ifeq ($(DESIGN_NAME),ks_dec_spine)
export MACRO_PLACEMENT_TCL = $(CURDIR)/syn/macro_grid.tcl
endif

# With the register slave in its register region, the sequencer's 13 macros as the macro placer
# set them left 34 router violations on M4 at their pins, so they are set in the grid too.
ifeq ($(DESIGN_NAME),ks_seq)
export MACRO_PLACEMENT_TCL = $(CURDIR)/syn/macro_grid.tcl
endif

# The decoder core is built from eight lane slices in two half rows of four, the upper row
# mirrored, with the spine's cells and macros in a strip between them, where every slice has its
# ports. With the spine on one side of a single row, it gathered in the middle of its strip and
# global routing fell short of horizontal tracks there, so the density stays low.
ifeq ($(DESIGN_NAME),ks_dec_core)
export MACRO_PLACEMENT_TCL = $(CURDIR)/syn/dec_core_floorplan.tcl
export DIE_AREA = 0 0 690.066 750.33
export CORE_AREA = 1.026 1.08 689.04 749.25
export CORE_UTILIZATION =
export PLACE_DENSITY = 0.35
endif

# Routed with the default hold margin, a path of ks_cal_hold ended 0.2 ps short of hold at the
# fast corner, so its hold repair aims 10 ps over.
ifeq ($(DESIGN_NAME),ks_cal_hold)
export HOLD_SLACK_MARGIN = 10
endif

# the macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# The top's own logic has 139 cells and 343 ports, and at 40% the core could not hold the
# flow's port buffers.
ifeq ($(DESIGN_NAME),ks_top_glue)
export CORE_UTILIZATION = 10
endif

# units laid out below their full size
include $(CURDIR)/syn/sizes.mk

# The soft buffer's slot slices stand in two rows around a channel of 280 um, which carries the
# write channel and the read tree and holds the cells, about 4% of the channel. The die is set
# from the slices and the channel, for 4 slots where syn/sizes.mk sets them or the full 16. The
# cells are spread at a low density, because at the platform's density they gathered in the middle
# of the channel, where the port nets and the read words meet.
ifeq ($(DESIGN_NAME),ks_soft_buffer)
export MACRO_PLACEMENT_TCL = $(CURDIR)/syn/soft_buffer_floorplan.tcl
export IO_CONSTRAINTS = $(CURDIR)/syn/soft_buffer_pins.tcl
export PDN_TCL = $(CURDIR)/syn/soft_buffer_pdn.tcl
ifneq ($(filter NUM_SLOTS=4,$(PARAMETERS_ks_soft_buffer)),)
export DIE_AREA = 0 0 435.68 758.43
export CORE_AREA = 1.026 1.08 434.654 757.35
else
export DIE_AREA = 0 0 1736.586 758.43
export CORE_AREA = 1.026 1.08 1735.56 757.35
endif
export CORE_UTILIZATION =
export PLACE_DENSITY = 0.20
# At the full size the flow's repair after global routing buffered some 42,000 nets running into or
# over the slices and left global routing over capacity. The soft buffer repairs timing alone after
# global routing, and its clock tree stage aims 100 ps over setup.
export SKIP_INCREMENTAL_REPAIR = 1
export PRE_CTS_TCL = $(CURDIR)/syn/soft_buffer_cts.tcl
export POST_GLOBAL_ROUTE_TCL = $(CURDIR)/syn/soft_buffer_grt.tcl
# Those repairs keep their margins on the global routes' estimate, so the nets near a limit on the
# extracted wires of the detailed routes are repaired and routed again.
export POST_DETAIL_ROUTE_TCL = $(CURDIR)/syn/soft_buffer_eco.tcl
endif

export CORE_UTILIZATION ?= 40

# ks_host_master has more ports than every second track of its edge can take
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The soft buffer's read words and port inputs cross a row of slices on M7, so their pins take
# every third track to spread them over about two slices.
ifeq ($(DESIGN_NAME),ks_soft_buffer)
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks
endif

# Leaf blocks, one level deep. A block is laid out under its parent's name, where the parent's
# flow looks for its abstract.
include $(CURDIR)/syn/blocks.mk
BLOCK_PARENT := $(strip $(foreach parent,$(patsubst BLOCKS_%,%,$(filter BLOCKS_%,$(.VARIABLES))), \
  $(if $(filter $(DESIGN_NAME),$(BLOCKS_$(parent))),$(parent))))
export BLOCKS = $(BLOCKS_$(DESIGN_NAME))
export DESIGN_NICKNAME ?= $(if $(BLOCK_PARENT),$(BLOCK_PARENT)_$(DESIGN_NAME),$(DESIGN_NAME))

# The stock block rules give the parent one typical model of each block. The slow model is
# taken at WC and the fast one at BC instead, and the typical model is left out. A leaf's port
# budgets count from the clock at its port, so the parent's clock tree is balanced to the blocks'
# clock pins and not to the registers behind them.
ifneq ($(BLOCKS),)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(filter-out $(BLOCK_TYP_LIBS),$(ADDITIONAL_LIBS)) \
                      $(BLOCK_SLOW_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(filter-out $(BLOCK_TYP_LIBS),$(ADDITIONAL_LIBS)) \
                      $(BLOCK_FAST_LIBS)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay
endif

# A leaf routes up to M5 under its own grid, below the parent's M6 straps and routes. Its
# abstract is timed at three corners named as the parent's flow reads the models.
ifneq ($(BLOCK_PARENT),)
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(CURDIR)/syn/pdn_block.tcl
export TYP_LIB_FILES = $(TC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export SLOW_LIB_FILES = $(WC_LIB_FILES)
export FAST_LIB_FILES = $(BC_LIB_FILES)
endif
