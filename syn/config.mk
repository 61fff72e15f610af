# =============================================================================
# config.mk : OpenROAD flow configuration of every synthesis target
# =============================================================================

# -----------------------------------------------------------------------------
# Target selection
# -----------------------------------------------------------------------------

# SBQ_UNIT names one target: engine, ingest, round_buffer, scheduler, checker,
# release, frame, handoff, regs, top, tophier or full. The units default to the
# full-size build, top and tophier to the reduced build that goes through
# layout and full to the default build. top is synthesized flat, and tophier is
# the layout of that netlist with the engines as hardened blocks.
SBQ_UNIT ?= engine

ifeq ($(SBQ_UNIT),top)
  SBQ_DMAX    ?= 5
  SBQ_ENGINES ?= 2
  export DESIGN_NAME = sbq_top
else ifeq ($(SBQ_UNIT),tophier)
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

# this file is also included by the block configurations one folder down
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

# -----------------------------------------------------------------------------
# Timing repair and routing
# -----------------------------------------------------------------------------

# Repair aims 20 ps past zero, because the placement estimates it works on
# differ from the extracted parasitics of the routed block.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN  = 20

export MIN_ROUTING_LAYER = M2
export MAX_ROUTING_LAYER = M7

# -----------------------------------------------------------------------------
# Blocks of the hierarchical layout
# -----------------------------------------------------------------------------

# A block routes up to M6 and brings its power grid out on M6, so the parent
# can route on M7 across it and strap its own grid to the block's.
ifeq ($(SBQ_BLOCK),1)
  export PDN_TCL           = $(SBQ_SYN_DIR)/pdn_block.tcl
  export MAX_ROUTING_LAYER = M6
  export CORE_UTILIZATION  = 35
endif

# The hierarchical top takes the netlist of the flat synthesis with each engine
# replaced by the block (make pnr-tophier writes it), and adds the block's
# slow and fast views to the corners.
SBQ_HIER_BLOCKS ?= sbq_engine_syn sbq_scheduler_syn

ifeq ($(SBQ_UNIT),tophier)
  export BLOCKS              = $(SBQ_HIER_BLOCKS)
  export SYNTH_NETLIST_FILES = $(WORK_HOME)/blocks/$(DESIGN_NICKNAME).v
  export PDN_TCL             = $(SBQ_SYN_DIR)/pdn_parent.tcl
  export CORE_UTILIZATION    = 30
  SBQ_BLOCK_VIEW = $(foreach block,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/base/$(block)_$(1).lib)
  export WC_LIB_FILES += $(call SBQ_BLOCK_VIEW,WC)
  export BC_LIB_FILES += $(call SBQ_BLOCK_VIEW,BC)
endif
