# =============================================================================
# Makefile : lint, test, elaboration, mutants and synthesis
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

TOP         ?= sbq_top
FILELIST    := rtl/sbq.f
LINT_CFG    := rtl/sbq_lint.vlt
BUILD       := build
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

# shipped builds: D_MAX at four engines, engine count at D_MAX 11
BUILDS      := 3:4 5:4 7:4 11:4 17:4 11:2 11:3 11:5 11:6 11:7 11:8
ELAB_BUILDS := 3:2 11:4

.PHONY: all ci lint test coverage elab mutants mutants-draw synth sanity clean

all: ci

# The coverage run is the test run of CI, so the suite runs once.
ci: lint elab formal mutants coverage

# -----------------------------------------------------------------------------
# lint
# -----------------------------------------------------------------------------

lint:
	@for build in $(BUILDS); do \
	  d=$${build%%:*}; n=$${build##*:}; \
	  echo "lint D_MAX=$$d NUM_ENGINES=$$n"; \
	  verilator --lint-only -Wall -Irtl $(LINT_CFG) -F $(FILELIST) \
	    --top-module $(TOP) -GDMax=$$d -GNumEngines=$$n; \
	  slang -q -Irtl -F $(FILELIST) --top $(TOP) \
	    -G DMax=$$d -G NumEngines=$$n; \
	done

# -----------------------------------------------------------------------------
# test
# -----------------------------------------------------------------------------

test:
	python3 -m pytest -n $(JOBS) --dist loadfile dv/tests

# -----------------------------------------------------------------------------
# coverage: the test suite on coverage builds, then the figures
# -----------------------------------------------------------------------------

COV_BUILD := $(BUILD)/cov

coverage:
	rm -rf $(COV_BUILD)/data $(COV_BUILD)/merged.dat $(COV_BUILD)/summary.txt
	SBQ_COVERAGE=1 python3 -m pytest -n $(JOBS) --dist loadfile dv/tests
	python3 dv/coverage/check_coverage.py --data $(COV_BUILD)/data \
	  --merged $(COV_BUILD)/merged.dat --report $(COV_BUILD)/summary.txt

# -----------------------------------------------------------------------------
# elaboration: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------

# The design is read as for synthesis, with behavioural arrays in the RAM
# wrappers (the PDK macros are chosen only in the layout flow).

elab:
	@mkdir -p $(BUILD)/elab
	@for build in $(ELAB_BUILDS); do \
	  d=$${build%%:*}; n=$${build##*:}; \
	  echo "elab D_MAX=$$d NUM_ENGINES=$$n"; \
	  yosys -q -l $(BUILD)/elab/elab_$${d}_$${n}.log -p " \
	    read_slang -Irtl -F $(FILELIST) --top $(TOP) \
	      -G DMax=$$d -G NumEngines=$$n; \
	    hierarchy -check -top $(TOP); \
	    proc; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    flatten; \
	    opt_clean; \
	    check -assert"; \
	done

# -----------------------------------------------------------------------------
# mutants
# -----------------------------------------------------------------------------

mutants:
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv

mutants-draw:
	python3 dv/mutants/draw_mutants.py --table dv/mutants/mutants.tsv

# -----------------------------------------------------------------------------
# synthesis and slow-corner timing (OpenROAD flow scripts in FLOW_HOME)
# -----------------------------------------------------------------------------

# units at the default build, the top at the reduced layout build
SYN_UNITS ?= engine ingest round_buffer scheduler checker release frame top
SYN_FLOW   = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk

synth: $(addprefix synth-,$(SYN_UNITS))

# not phony: make skips pattern rules for phony targets
synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(SYN_FLOW) SBQ_UNIT=$* synth
	$(SYN_FLOW) SBQ_UNIT=$* run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl

# -----------------------------------------------------------------------------
# decoding sanity: logical failure rates at d = 5 and 7, 1 % noise
# -----------------------------------------------------------------------------

SANITY_PERIODS ?= 400

sanity:
	python3 dv/tests/sanity_run.py --periods $(SANITY_PERIODS)

clean:
	rm -rf $(BUILD)
