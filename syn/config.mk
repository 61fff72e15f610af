# =============================================================================
# config.mk : OpenROAD flow configuration of every synthesis target
# =============================================================================

# -----------------------------------------------------------------------------
# Target selection
# -----------------------------------------------------------------------------

# SBQ_UNIT names one target: engine, grow, fuse, peel, engine_load,
# engine_ctrl, engine_corr, ingest, round_buffer, scheduler, checker, release,
# frame, handoff, regs, weight_table, top or full. The units default to the
# full-size build, top to the reduced build and full to the default build.
SBQ_UNIT ?= engine

ifeq ($(SBQ_UNIT),top)
  SBQ_DMAX    ?= 5
  SBQ_ENGINES ?= 2
  export DESIGN_NAME = sbq_top
else ifeq ($(SBQ_UNIT),full)
  SBQ_DMAX    ?= 11
  SBQ_ENGINES ?= 4
  export DESIGN_NAME = sbq_top
else
  SBQ_DMAX    ?= 11
  SBQ_ENGINES ?= 4
  export DESIGN_NAME = sbq_$(SBQ_UNIT)_syn
endif

export PLATFORM           = asap7
export DESIGN_NICKNAME    = sbq_$(SBQ_UNIT)_d$(SBQ_DMAX)_e$(SBQ_ENGINES)
export VERILOG_TOP_PARAMS = DMax $(SBQ_DMAX) NumEngines $(SBQ_ENGINES)

SBQ_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SBQ_ROOT    := $(abspath $(SBQ_SYN_DIR)/..)

export WORK_HOME ?= $(SBQ_ROOT)/build/syn
export TMPDIR    ?= /tmp

# -----------------------------------------------------------------------------
# Sources and constraints
# -----------------------------------------------------------------------------

SBQ_RTL := $(addprefix $(SBQ_ROOT)/rtl/,$(filter %.sv,$(shell cat $(SBQ_ROOT)/rtl/sbq.f)))

export VERILOG_FILES        = $(SBQ_RTL) $(wildcard $(SBQ_SYN_DIR)/$(DESIGN_NAME).sv)
export VERILOG_INCLUDE_DIRS = $(SBQ_ROOT)/rtl
# the RAM wrappers map large arrays to the PDK macros only in this flow
export VERILOG_DEFINES      = -D SBQ_ASAP7_MACROS
export SDC_FILE             = $(SBQ_SYN_DIR)/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# modules over the platform's keep size stay whole for the per-module report
export SYNTH_HIERARCHICAL = 1
# the platform adder map is left out on ASAP7
export ADDER_MAP_FILE     =

# -----------------------------------------------------------------------------
# Memory macros
# -----------------------------------------------------------------------------

# every shape the RAM wrappers can pick; unused ones cost nothing
SBQ_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
             fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
             fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 \
             fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(SBQ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(SBQ_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

# Setup and hold are timed at both corners, WC (SS, 0.63 V, 100 C) and BC
# (FF, 0.77 V, 25 C). The macros have one liberty view, used at both.
export CORNER       = WC
export CORNERS      = WC BC
SBQ_MACRO_LIBS      = $(foreach macro,$(SBQ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(SBQ_MACRO_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(SBQ_MACRO_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# The engine and the scheduler routed congested at 40 %, so they get more
# room, and so do the engine's growth, fusion and peeling units. The fakeregfile macros have every pin on one vertical edge, so the
# engine's wider halo in x leaves a channel where the pins of two facing
# macros reach the upper layers.
ifneq ($(filter engine grow fuse peel,$(SBQ_UNIT)),)
  export CORE_UTILIZATION = 30
  export MACRO_PLACE_HALO = 5 2
else ifeq ($(SBQ_UNIT),scheduler)
  export CORE_UTILIZATION = 25
endif

# -----------------------------------------------------------------------------
# Timing repair and routing
# -----------------------------------------------------------------------------

# Repair aims 20 ps past zero, because the placement estimates it works on
# differ from the extracted parasitics of the routed block.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN  = 20

# hold buffers at the inputs of wide units
export PRE_CTS_TCL          = $(SBQ_SYN_DIR)/repair_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SBQ_SYN_DIR)/repair_buffers.tcl

export MIN_ROUTING_LAYER = M2
export MAX_ROUTING_LAYER = M7
