# Layout of the instruction front end or of one of its units in ASAP7, from
# the netlist of the synthesis step. Pick the block with DESIGN_NAME and the
# build with WH_BUILD (large or small).

WH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
WH_BUILD ?= large
WH_SUFFIX := $(if $(filter small,$(WH_BUILD)),-small,)

export DESIGN_NAME ?= wh_uop_queue
export DESIGN_NICKNAME = $(DESIGN_NAME)$(WH_SUFFIX)
export PLATFORM = asap7

# NETLIST AND CONSTRAINTS
# The synthesized netlist stands in for the sources. WH_SYNTH_DIR is the
# synthesis folder of the build folder in use.
WH_SYNTH_DIR ?= $(WH_ROOT)/build/synth
export SYNTH_NETLIST_FILES = $(WH_SYNTH_DIR)/$(DESIGN_NICKNAME)/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(WH_ROOT)/syn/wh_ifu.sdc

# CELLS
# RVT first, with LVT cells on the paths that need them, as in synthesis.
export ASAP7_USE_VT = RVT LVT

# MACROS
WH_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
            fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
            fakeram7_2048x39 fakeram_32x46 fakeram_64x20 fakeram_64x22 \
            fakeram_256x64 fakeram_256x128 fakeram_512x8 \
            fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(WH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(WH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# Setup is closed at the slow corner and hold at the fast one.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is repaired on global-route parasitics, and the extracted wires of the
# final route can take a little of it back. A register-to-port path of the
# aligner ended 0.6 ps short at BC with no margin, so repair aims 5 ps past
# zero (the library time unit is the picosecond).
export HOLD_SLACK_MARGIN = 5

# FLOORPLAN AND PLACEMENT
ifeq ($(filter $(DESIGN_NAME),wh_icache wh_uop_cache),)
export CORE_UTILIZATION ?= 40
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# I-CACHE FLOORPLAN
# The register files go in columns by syn/wh_icache_macros.tcl, which needs a
# fixed core: eleven macros a column set its height, the ways its width.
ifeq ($(DESIGN_NAME),wh_icache)
ifeq ($(WH_BUILD),small)
export DIE_AREA = 0 0 300 420
export CORE_AREA = 2 2 298 418
else
export DIE_AREA = 0 0 440 440
export CORE_AREA = 2 2 438 438
endif
export MACRO_PLACEMENT_TCL = $(WH_ROOT)/syn/wh_icache_macros.tcl
endif

# BPU FLOORPLAN
# The large BPU's clock pin went to a corner of a 412 um die, and its tree
# reached 497 ps at the slow corner, against the 200 ps that the port budgets
# take for it.
ifeq ($(DESIGN_NAME),wh_bpu)
ifneq ($(WH_BUILD),small)
# The RAM macros are 82% of the design area, so 40% left the rows 12% full.
export CORE_UTILIZATION = 55
# The tree starts from the middle of the top edge instead of a corner.
export PRE_IO_PLACEMENT_TCL = $(WH_ROOT)/syn/wh_bpu_pins.tcl
endif
endif

# BPU HOLD
# With the common 5 ps margin, both builds' layouts on the split crossing
# times lost hold between repair and the extracted wires of the final route,
# on register-to-port paths at BC (p4_ckpt to ftq_ckpt, p4_meta to
# ftq_meta), and ended 7.1 ps (large) and 8.5 ps (small) short. Repair aims
# 25 ps past zero, as the small call-graph prefetcher's does, which left
# 2.2 ps and 1.5 ps short on a few of the same paths.
ifeq ($(DESIGN_NAME),wh_bpu)
export HOLD_SLACK_MARGIN = 25
endif

# RETURN-STACK FLOORPLAN
# The shadow stack's register files go in a row by syn/wh_ras_macros.tcl, so
# that no pin edge faces another macro.
ifeq ($(DESIGN_NAME),wh_ras)
export MACRO_PLACEMENT_TCL = $(WH_ROOT)/syn/wh_ras_macros.tcl
endif

# CALL-GRAPH PREFETCHER HOLD
# The small unit's clock tree arrives up to 14 ps earlier at BC once the final
# route is extracted than in repair, which left a register-to-port path 0.5 ps
# short, so its repair aims 25 ps past zero.
ifeq ($(DESIGN_NAME)-$(WH_BUILD),wh_cgp-small)
export HOLD_SLACK_MARGIN = 25
endif

# MICRO-OP CACHE HOLD
# The small unit's first layout after the early redirect ended 0.1 ps short
# of hold at BC with the common 5 ps margin, so its repair aims 25 ps past
# zero as the small call-graph prefetcher's does. The large one does the
# same, because its register-to-RAM write data paths (ins_data_q to the data
# macros' wdata_in) ended 13.7 ps short at BC with 5 ps. With 25 ps the rows
# beside those RAMs had no room for all of the padding, and two of the paths
# still end 10.3 and 4.4 ps short.
ifeq ($(DESIGN_NAME),wh_uop_cache)
export HOLD_SLACK_MARGIN = 25
endif

# MICRO-OP QUEUE HOLD
# The small unit's layout left a register-to-port path (count_q[1] to
# deliver_valid[1]) 0.2 ps short of hold at BC with the common 5 ps margin,
# so its repair aims 25 ps past zero.
ifeq ($(DESIGN_NAME)-$(WH_BUILD),wh_uop_queue-small)
export HOLD_SLACK_MARGIN = 25
endif

# DECODER HOLD
# The large unit's layout left its register-to-port paths (f6_uop to uop)
# 3.2 ps short of hold at BC with the common 5 ps margin, so its repair aims
# 25 ps past zero.
ifeq ($(DESIGN_NAME)-$(WH_BUILD),wh_decoder-large)
export HOLD_SLACK_MARGIN = 25
endif

# MICRO-OP CACHE FLOORPLAN
# The data register files go in columns by syn/wh_uop_cache_macros.tcl, one
# tile of every way a column, which needs a fixed core: two tiers of columns
# set the large core's height and three the small one's.
ifeq ($(DESIGN_NAME),wh_uop_cache)
ifeq ($(WH_BUILD),small)
export DIE_AREA = 0 0 270 290
export CORE_AREA = 2 2 268 288
else
export DIE_AREA = 0 0 400 520
export CORE_AREA = 2 2 398 518
endif
export MACRO_PLACEMENT_TCL = $(WH_ROOT)/syn/wh_uop_cache_macros.tcl
# Hold repair pads thousands of paths from the ports under a tree of about
# 500 ps, and at the default density the rows beside their registers had no
# room left for the buffers.
export PLACE_DENSITY = 0.40
endif

# FTQ PLACEMENT
# At the common density the large unit's hold repair found no room beside the
# checkpoint buffer without slowing the checkpoint read, and paths from ckpt
# and meta into it and the metadata RAMs ended 31.9 ps short at BC. Placement
# aims at half density to leave room for the padding.
ifeq ($(DESIGN_NAME)-$(WH_BUILD),wh_ftq-large)
export PLACE_DENSITY = 0.50
endif

# PINS
# Several units have more port bits than every second track of the die edge
# holds, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
