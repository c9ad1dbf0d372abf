# ============================================================================
# config.mk : OpenROAD flow configuration for Bingol-FRC
# ============================================================================

FRC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# ----------------------------------------------------------------------------
# Build and sources
# ----------------------------------------------------------------------------
# FRC_UNIT names the module of this run, for example frc_memport, and
# FRC_BLACKBOXES the listed modules below it that have runs of their own.
# The SDC gives a unit with clk_in_i or clk_out_i that clock as well.
export FRC_BUILD       ?= tv
export FRC_UNIT        ?=
export FRC_BLACKBOXES  ?=
export PLATFORM         = asap7

ifeq ($(FRC_UNIT),)
export DESIGN_NAME      = frc_top
export DESIGN_NICKNAME  = frc_$(FRC_BUILD)
else
export DESIGN_NAME      = $(FRC_UNIT)
export DESIGN_NICKNAME  = frc_$(FRC_BUILD)_$(FRC_UNIT)
endif

# Every module is synthesized with its default parameters. The stitch of
# the netlists refuses an instance that overrides them.
FRC_FILE_LIST          := $(shell cat $(FRC_ROOT)/rtl/frc_$(FRC_BUILD).f)

export VERILOG_FILES        = $(addprefix $(FRC_ROOT)/rtl/,$(filter %.sv,$(FRC_FILE_LIST))) \
                              $(FRC_ROOT)/rtl/common/frc_asap7_macros.sv
export VERILOG_INCLUDE_DIRS = $(FRC_ROOT)/rtl/common
export VERILOG_DEFINES      = -D FRC_ASAP7_MACROS \
                              $(patsubst +define+%,-D %,$(filter +define+%,$(FRC_FILE_LIST)))
export SDC_FILE             = $(FRC_ROOT)/syn/frc.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_BLACKBOXES   = $(FRC_BLACKBOXES)
export ADDER_MAP_FILE     =

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Memory macros
# ----------------------------------------------------------------------------
FRC_MACROS = fakeram7_256x256 \
             fakeram7_64x256 \
             fakeram7_2048x39 \
             fakeram7_256x34 \
             fakeram7_256x32 \
             fakeram7_128x64 \
             fakeram7_64x28 \
             fakeram7_64x25 \
             fakeram7_64x21 \
             fakeram_256x128 \
             fakeram_256x64 \
             fakeram_64x22 \
             fakeram_64x20 \
             fakeram_32x46 \
             fakeram_512x8 \
             fakeregfile_128x64 \
             fakeregfile_64x64 \
             fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(FRC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FRC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55
export MACRO_PLACE_HALO  = 2 2

# The patch cut takes a whole window and its bands as ports, about 10,600
# pins, which do not fit the die perimeter of its cell area on two layers
# at two tracks apart. Its pins go on four layers, a track apart, and its
# die is made larger than its cells need, so that the perimeter holds them.
ifeq ($(FRC_UNIT),frc_refine_patch)
export CORE_UTILIZATION = 32
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Capture has 35 macros, 31 of them 166.6 um tall, each with its pins on one
# long side. A placement script puts them in two rows whose pairs face
# channels, with the logic between the rows, so that the band's write data,
# the clock tree and the port paths stay short (syn/capture_macros.tcl). The
# clock pins are placed at the middle band (syn/capture_pins.tcl). The die
# holds the rows of the placement script with 5 um and 3 um to spare.
ifeq ($(FRC_UNIT),frc_capture)
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 448.2 395.4
export CORE_AREA           = 1.08 1.08 447.1 394.3
export MACRO_PLACEMENT_TCL = $(FRC_ROOT)/syn/capture_macros.tcl
export IO_CONSTRAINTS      = $(FRC_ROOT)/syn/capture_pins.tcl
endif

# ----------------------------------------------------------------------------
# Placement, timing repair and reports
# ----------------------------------------------------------------------------
export PRE_DETAIL_PLACE_TCL   = $(FRC_ROOT)/syn/repair.tcl
export PRE_CTS_TCL            = $(FRC_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL   = $(FRC_ROOT)/syn/repair.tcl
export POST_FINAL_REPORT_TCL  = $(FRC_ROOT)/syn/corners.tcl

# Extraction also makes the clock tree 12 to 17 % faster, which moves the
# skew between two flops, or between a launching flop and the reference pin
# of the port delays, by up to about 16 ps. Repair therefore aims 20 ps
# above the requirement, on top of the derate of syn/repair.tcl.
export HOLD_SLACK_MARGIN      = 20

# ----------------------------------------------------------------------------
# Detailed routing
# ----------------------------------------------------------------------------
# The router keeps every worker of a batch in memory until the batch ends,
# so its peak follows the die area rather than the thread count. Pin access
# runs on a single thread anyway, so two threads cost little time.
export NUM_CORES ?= 2
