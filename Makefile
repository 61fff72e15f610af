# =============================================================================
# Makefile : lint, test, elaboration, mutants, synthesis and layout
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

TOP         ?= sbq_top
FILELIST    := rtl/sbq.f
LINT_CFG    := rtl/sbq_lint.vlt
BUILD       := build
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

# Compiler cache of the simulation builds: Verilator's runtime library and
# every unchanged C++ file of a mutant copy are compiled once per run. The
# cache lies in the build folder, and paths below the tree are hashed
# relative to it, so the mutant copies under build/ hit it too.
ifneq ($(shell command -v ccache),)
  export OBJCACHE         ?= ccache
  export CCACHE_DIR       ?= $(CURDIR)/$(BUILD)/ccache
  export CCACHE_BASEDIR   ?= $(CURDIR)
  export CCACHE_NOHASHDIR ?= 1
endif

# Shipped builds, each with a top-level test in CI: D_MAX 3 to 17 and the
# engine counts 2 to 8 at small D_MAX. The builds below them are linted in CI
# but run too long for its top-level tests. make top-sweep runs 5:6, and
# make soak-top runs 11:3 and 11:8.
BUILDS      := 3:2 5:4 7:4 11:4 17:4 5:3 5:5 3:6 5:7 5:8
LINT_ONLY   := 5:6 11:2 11:3 11:5 11:6 11:7 11:8
ELAB_BUILDS := 3:2 11:4

.PHONY: all ci lint test coverage elab formal formal-deep mutants mutants-draw synth synth-engine-d5 pnr gls sanity sanity-circuit sanity-circuit-rtl top-sweep top-long clean

all: ci

# The coverage run is the test run of CI, so the suite runs once. On a
# machine of CI_SIDE_CORES or more cores lint, elab and formal run one after
# another beside it, into a log that is shown when both are done, and the
# mutants follow on every core. The suite's last items leave cores idle,
# which the side run fills. On fewer cores every target runs in turn.
CI_SIDE_CORES ?= 6
CI_SIDE_LOG    = $(BUILD)/ci_side.log

ci:
	@if [ "$$(nproc)" -ge $(CI_SIDE_CORES) ]; then \
	  mkdir -p $(BUILD); \
	  rm -f $(CI_SIDE_LOG).rc; \
	  ( if $(MAKE) --no-print-directory lint elab formal LINT_JOBS=2 \
	      > $(CI_SIDE_LOG) 2>&1; then echo 0; else echo 1; fi \
	      > $(CI_SIDE_LOG).rc ) & side=$$!; \
	  status=0; \
	  $(MAKE) --no-print-directory coverage || status=1; \
	  wait $$side || true; \
	  echo "=== lint, elab and formal (run beside the coverage run)"; \
	  cat $(CI_SIDE_LOG); \
	  [ "$$(cat $(CI_SIDE_LOG).rc)" = 0 ] || status=1; \
	  $(MAKE) --no-print-directory mutants || status=1; \
	  exit $$status; \
	else \
	  $(MAKE) --no-print-directory lint elab formal mutants coverage; \
	fi

# -----------------------------------------------------------------------------
# lint
# -----------------------------------------------------------------------------

FORMAT_FILES = $(wildcard rtl/*.sv rtl/*.svh dv/tb/*.sv dv/tb/asap7/*.sv dv/formal/*.sv syn/*.sv)

# synthesis tops, elaborated by slang at the layout build and the default one
SYN_TOPS = $(wildcard syn/*_syn.sv)

# builds linted LINT_JOBS at a time, each into its own log, shown in order
LINT_JOBS ?= $(JOBS)

# The second Verilator pass reads the design without its assertions and
# reports only a reset that is also used as data, with no waiver.
LINT_RESETS = --lint-only -DSYNTHESIS -Wno-lint -Wno-style -Wwarn-SYNCASYNCNET

lint:
	@mkdir -p $(BUILD)/lint && rm -f $(BUILD)/lint/lint_*
	@echo $(BUILDS) $(LINT_ONLY) | tr ' ' '\n' | xargs -P $(LINT_JOBS) -I{} sh -c ' \
	  d=$${1%%:*}; n=$${1##*:}; log=$(BUILD)/lint/lint_$${d}_$${n}.log; \
	  status=0; \
	  { echo "lint D_MAX=$$d NUM_ENGINES=$$n"; \
	    verilator --lint-only -Wall -Irtl $(LINT_CFG) -F $(FILELIST) \
	      --top-module $(TOP) -GDMax=$$d -GNumEngines=$$n || status=1; \
	    verilator $(LINT_RESETS) -Irtl -F $(FILELIST) \
	      --top-module $(TOP) -GDMax=$$d -GNumEngines=$$n || status=1; \
	    slang -q -Irtl -F $(FILELIST) --top $(TOP) \
	      -G DMax=$$d -G NumEngines=$$n || status=1; } > $$log 2>&1; \
	  echo $$status > $$log.rc' sh {}
	@status=0; \
	for build in $(BUILDS) $(LINT_ONLY); do \
	  log=$(BUILD)/lint/lint_$${build%%:*}_$${build##*:}.log; \
	  cat $$log; \
	  [ "$$(cat $$log.rc 2>/dev/null)" = 0 ] || status=1; \
	done; \
	for file in $(FORMAT_FILES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || \
	    { echo "Verible formatting differs: $$file"; status=1; }; \
	done; \
	for top in $(SYN_TOPS); do \
	  for build in 5:2 11:4; do \
	    slang -q -Irtl -F $(FILELIST) $$top --top $$(basename $$top .sv) \
	      -G DMax=$${build%%:*} -G NumEngines=$${build##*:} || \
	      { echo "synthesis top does not elaborate: $$top ($$build)"; status=1; }; \
	  done; \
	done; \
	exit $$status

# -----------------------------------------------------------------------------
# test
# -----------------------------------------------------------------------------

# Items start in the order that dv/tests/conftest.py gives them, so xdist
# keeps it (--no-loadscope-reorder).
PYTEST_ARGS := -n $(JOBS) --dist loadgroup --no-loadscope-reorder

test:
	python3 -m pytest $(PYTEST_ARGS) dv/tests

# -----------------------------------------------------------------------------
# coverage: the test suite on coverage builds, then the figures
# -----------------------------------------------------------------------------

COV_BUILD := $(BUILD)/cov

coverage:
	rm -rf $(COV_BUILD)/data $(COV_BUILD)/merged.dat $(COV_BUILD)/summary.txt
	SBQ_COVERAGE=1 python3 -m pytest $(PYTEST_ARGS) --durations=30 dv/tests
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
# formal: SymbiYosys proofs, every task must end in PASS
# -----------------------------------------------------------------------------

# file:task pairs, each with its own timeout in its .sby file. The tasks
# start in order of processor time, longest first, so that the last ones to
# finish are short and neither job waits long on the other.
FORMAL_TASKS ?= control:path_cover control:path_hang_cover control:path_circuit_cover \
                release_timing:prove epoch:spacing_e epoch:spacing_c epoch:spacing_d \
                epoch:spacing_b release_timing:bmc fuse_parity:bmc epoch:prove_pipe \
                epoch:spacing_a fuse_parity:bmc_pair release_timing:one_due ram_1r1w:fold2 \
                ram_1r1w:read_always sched_order:prove ram_1r1w:fold0 epoch:prove_count \
                epoch:lemma unpack_latency:prove
FORMAL_JOBS  ?= 2

# longer runs, outside CI
FORMAL_DEEP_TASKS ?= epoch:prove_spacing epoch:bmc epoch:cover control:bmc control:cover \
                     fuse_parity:deep fuse_parity:cover_deep

# $(call formal_run,task list), passing on a return code of 0, which sby
# gives to the expected result (a task with expect fail passes on FAIL)
define formal_run
	@command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@echo $(1) | tr ' ' '\n' | xargs -P $(FORMAL_JOBS) -I{} sh -c ' \
	  file=$${1%%:*}; task=$${1##*:}; \
	  sby -f -d $(BUILD)/formal/$${file}_$${task} dv/formal/$${file}.sby $$task \
	    > $(BUILD)/formal/$${file}_$${task}.log 2>&1; \
	  echo "formal $$file $$task: $$(cat $(BUILD)/formal/$${file}_$${task}/status 2>/dev/null \
	    || echo ERROR)"' sh {}
	@fail=0; for pair in $(1); do \
	  file=$${pair%%:*}; task=$${pair##*:}; \
	  status=$$(cat $(BUILD)/formal/$${file}_$${task}/status 2>/dev/null || echo ERROR 1); \
	  if [ "$$(echo $$status | cut -d' ' -f2)" != 0 ]; then \
	    echo "formal $$file $$task failed: $$status"; fail=1; fi; \
	done; exit $$fail
endef

formal:
	$(call formal_run,$(FORMAL_TASKS))

formal-deep:
	$(call formal_run,$(FORMAL_DEEP_TASKS))

# -----------------------------------------------------------------------------
# mutants
# -----------------------------------------------------------------------------

MUTANT_JOBS ?= $(JOBS)

mutants:
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv \
	  --jobs $(MUTANT_JOBS)

# units and the test that each new row of theirs runs against
MUTANT_UNITS ?= sbq_checker=dv/tests/test_checker.py::test_checker_engines4,$\
                sbq_engine=dv/tests/test_engine.py::test_engine[7-16],$\
                sbq_frame=dv/tests/test_record.py::test_record_d11,$\
                sbq_fuse=dv/tests/test_fuse.py::test_fuse[11],$\
                sbq_grow=dv/tests/test_engine.py::test_engine[7-16],$\
                sbq_handoff=dv/tests/test_handoff.py::test_handoff_d11,$\
                sbq_ingest=dv/tests/test_ingest.py::test_ingest_dmax11,$\
                sbq_peel=dv/tests/test_peel.py::test_peel[11],$\
                sbq_regs=dv/tests/test_regs.py::test_regs_engines4,$\
                sbq_release=dv/tests/test_record.py::test_record_d11,$\
                sbq_round_buffer=dv/tests/test_round_buffer.py::test_round_buffer[11],$\
                sbq_sched=dv/tests/test_scheduler.py::test_scheduler_e4,$\
                sbq_weight_table=dv/tests/test_weight_table.py::test_weight_table_d11
MUTANT_COUNT ?= 2
MUTANT_SEED  ?= 2
# --exact takes each unit as one file rather than a file-name prefix
MUTANT_DRAW_FLAGS ?=

mutants-draw:
	python3 dv/mutants/draw_mutants.py --table dv/mutants/mutants.tsv \
	  --units "$(MUTANT_UNITS)" --count $(MUTANT_COUNT) --seed $(MUTANT_SEED) \
	  $(MUTANT_DRAW_FLAGS)

# -----------------------------------------------------------------------------
# synthesis and slow-corner timing (OpenROAD flow scripts in FLOW_HOME)
# -----------------------------------------------------------------------------

# units at the default build, the top at the reduced layout build and at the
# default build (full)
SYN_UNITS ?= engine ingest round_buffer scheduler checker release frame handoff regs weight_table top full
SYN_FLOW   = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk

synth: $(addprefix synth-,$(SYN_UNITS)) synth-engine-d5

# the engine of the layout build, on its own
synth-engine-d5:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(SYN_FLOW) SBQ_UNIT=engine SBQ_DMAX=5 synth
	$(SYN_FLOW) SBQ_UNIT=engine SBQ_DMAX=5 run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl

# not phony: make skips pattern rules for phony targets
synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(SYN_FLOW) SBQ_UNIT=$* synth
	$(SYN_FLOW) SBQ_UNIT=$* run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl

# -----------------------------------------------------------------------------
# layout (OpenROAD flow scripts in FLOW_HOME) and gate-level run
# -----------------------------------------------------------------------------

# Every unit of the D_MAX 5 two-engine build but the engine is laid out whole
# on its own. The engine is past 40,000 cells in both builds, so it is laid
# out unit by unit: fusion, peeling, load, control and correction at D_MAX 5
# and at D_MAX 11. The growth unit is past 40,000 cells at every D_MAX, so it
# is laid out at the reduced size of D_MAX 3. make pnr-<unit> with SBQ_DMAX
# and SBQ_ENGINES lays out one unit at any build.
PNR_UNITS        ?= scheduler ingest round_buffer checker handoff regs weight_table release frame
PNR_ENGINE_UNITS ?= fuse peel engine_load engine_ctrl engine_corr
PNR_GROW_BUILD    = 3 2
PNR_CORES        ?= 4
PNR_CHECK         = $(BUILD)/syn/reports/asap7/sbq_$(1)_d$(2)_e$(3)/base/layout_check.txt
PNR_CHECKS        = $(foreach unit,$(PNR_UNITS) $(PNR_ENGINE_UNITS),$(call PNR_CHECK,$(unit),5,2)) \
                    $(foreach unit,$(PNR_ENGINE_UNITS),$(call PNR_CHECK,$(unit),11,4)) \
                    $(call PNR_CHECK,grow,$(word 1,$(PNR_GROW_BUILD)),$(word 2,$(PNR_GROW_BUILD)))

.PHONY: pnr-units pnr-engine-units

pnr:
	@status=0; \
	$(MAKE) pnr-units || status=1; \
	$(MAKE) pnr-engine-units || status=1; \
	for check in $(PNR_CHECKS); do \
	  cat $$check && awk 'NR == 1 && / pass$$/ {ok = 1} END {exit !ok}' $$check || status=1; \
	done; \
	exit $$status

pnr-engine-units:
	@status=0; \
	for build in "5 2" "11 4"; do \
	  set -- $$build; \
	  for unit in $(PNR_ENGINE_UNITS); do \
	    $(MAKE) pnr-$$unit SBQ_DMAX=$$1 SBQ_ENGINES=$$2 || status=1; \
	  done; \
	done; \
	$(MAKE) pnr-grow SBQ_DMAX=$(word 1,$(PNR_GROW_BUILD)) SBQ_ENGINES=$(word 2,$(PNR_GROW_BUILD)) || status=1; \
	exit $$status

pnr-units:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) pnr-$$unit SBQ_DMAX=5 SBQ_ENGINES=2 || status=1; \
	done; \
	exit $$status

# the summary of an earlier run is removed first, so that only this run's
# check can pass make pnr
PNR_DMAX    = $(or $(SBQ_DMAX),$(if $(filter top,$*),5,11))
PNR_ENGINES = $(or $(SBQ_ENGINES),$(if $(filter top,$*),2,4))

pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -f $(call PNR_CHECK,$*,$(PNR_DMAX),$(PNR_ENGINES))
	$(SYN_FLOW) SBQ_UNIT=$* NUM_CORES=$(PNR_CORES) finish
	$(SYN_FLOW) SBQ_UNIT=$* run RUN_SCRIPT=$(CURDIR)/syn/layout_check.tcl

# make gls runs the synthesized D_MAX 3 two-engine top, which the flow
# synthesizes again when its sources have changed.
GLS_MODELS = $(wildcard dv/tb/asap7/*.sv)
GLS_DIR    = $(BUILD)/syn/results/asap7/sbq_top_d3_e2/base

gls:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(SYN_FLOW) SBQ_UNIT=top SBQ_DMAX=3 SBQ_ENGINES=2 synth
	python3 dv/tests/gls_run.py --dmax 3 --engines 2 \
	  --netlist $(GLS_DIR)/1_2_yosys.v --models $(GLS_MODELS)

# -----------------------------------------------------------------------------
# decoding sanity: logical failure rates at d = 5 and 7, 1 % noise
# -----------------------------------------------------------------------------

# SANITY_WORKERS simulations share the trials, each trial on its own seed,
# so the result does not depend on their number.
SANITY_PERIODS ?= 400
SANITY_WORKERS ?= 1

sanity:
	python3 dv/tests/sanity_run.py --periods $(SANITY_PERIODS) \
	  --workers $(SANITY_WORKERS)

# circuit mode on the RTL, 0.4 % per edge, weight 2 in every field
sanity-circuit-rtl:
	python3 dv/tests/sanity_run.py --circuit --periods $(SANITY_PERIODS) \
	  --workers $(SANITY_WORKERS)

# -----------------------------------------------------------------------------
# circuit-level decoding sanity of the model alone, d = 5 and 7
# -----------------------------------------------------------------------------

CIRCUIT_RATES   ?= 0.004
CIRCUIT_PERIODS ?= 4000
CIRCUIT_BUDGET  ?= 5000

sanity-circuit:
	python3 dv/tests/circuit_sanity.py --rates $(CIRCUIT_RATES) \
	  --periods $(CIRCUIT_PERIODS) --budget $(CIRCUIT_BUDGET)

# -----------------------------------------------------------------------------
# engine-count sweep: the builds that CI leaves out
# -----------------------------------------------------------------------------

top-sweep:
	SBQ_LONG=1 python3 -m pytest $(PYTEST_ARGS) -rA dv/tests/test_top_sweep.py

# -----------------------------------------------------------------------------
# long top-level cases, outside CI
# -----------------------------------------------------------------------------

# Every top-level file on the builds of CI, with the cases that CI leaves out.
# The builds that only top-sweep and soak-top run are left out.
TOP_LONG_FILES = $(filter-out dv/tests/test_top_sweep.py,$(wildcard dv/tests/test_top*.py))

top-long:
	SBQ_LONG=1 SBQ_TOP_LONG=1 python3 -m pytest $(PYTEST_ARGS) -rA \
	  $(TOP_LONG_FILES)

# -----------------------------------------------------------------------------
# long runs: engine windows per D_MAX of 3, 5, 11 and 17, dense-window search,
# stuck-bit probe, stuck growth node at three and eight engines
# -----------------------------------------------------------------------------

SOAK_WINDOWS ?= 2000

.PHONY: soak-engine soak-engine-circuit soak-top engine-search

soak-engine:
	SBQ_SOAK_TOTAL=$(SOAK_WINDOWS) python3 -m pytest -n 2 -rA \
	  dv/tests/test_engine.py -k test_engine_soak

# circuit-level windows, five times the CI count per D_MAX
soak-engine-circuit:
	SBQ_LONG=1 python3 -m pytest -n 2 -rA dv/tests/test_engine_circuit.py \
	  -k test_engine_circuit_long

# Dense windows ranked by the model (deepest finds, most fusions in one
# pass), the picked ones run on the engine bench at D_MAX 5, 11 and 17. Case
# files and reports go to $(BUILD)/engine_search. SEARCH_KEEP copies that many
# windows with the most cycles per step into the CI cases.
SEARCH_WINDOWS ?= 10200
SEARCH_PICK    ?= 200
SEARCH_SEED    ?= 1
SEARCH_KEEP    ?= 0

engine-search:
	python3 dv/tests/engine_search.py --windows $(SEARCH_WINDOWS) \
	  --pick $(SEARCH_PICK) --seed $(SEARCH_SEED) --workers 2 \
	  --keep $(SEARCH_KEEP) --out $(BUILD)/engine_search

# The fault probe writes its table to $(BUILD)/stuck_probe.md.
soak-top:
	SBQ_LONG=1 SBQ_PROBE_ALL=1 python3 -m pytest -n 2 -rA \
	  dv/tests/test_top_stuck.py || status=$$?; \
	cat $(BUILD)/stuck_probe.md 2>/dev/null || true; \
	exit $${status:-0}

clean:
	rm -rf $(BUILD)
