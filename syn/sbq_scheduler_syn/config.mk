# =============================================================================
# config.mk : scheduler block of the hierarchical top layout
# =============================================================================

# The scheduler is hardened as a block because the top's flat remainder would
# not route in this machine's memory with it. Its window table routed
# congested at 40 % utilization, so it gets more room.
override SBQ_UNIT = scheduler
SBQ_DMAX    ?= 5
SBQ_ENGINES ?= 2
SBQ_BLOCK   = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NICKNAME  = sbq_tophier_d$(SBQ_DMAX)_e$(SBQ_ENGINES)_$(DESIGN_NAME)
export CORE_UTILIZATION = 25
