# =============================================================================
# config.mk : engine block of the hierarchical top layout
# =============================================================================

# The engine is hardened once at the build of its parent top and placed there
# as a macro per engine. The flow finds this file by the block's name, and the
# results folder must carry the parent's nickname.
override SBQ_UNIT = engine
SBQ_DMAX    ?= 5
SBQ_ENGINES ?= 2
SBQ_BLOCK   = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NICKNAME = sbq_tophier_d$(SBQ_DMAX)_e$(SBQ_ENGINES)_$(DESIGN_NAME)
# The first detailed routing of this block left 9,633 violations at 35 %, so
# it gets more room.
export CORE_UTILIZATION = 30
