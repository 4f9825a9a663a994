# =============================================================================
# Makefile : lint, tests, elaboration and models of Tourmaline-HSR
# =============================================================================

include tools/flow.mk

BUILD       ?= build
SEED        ?= 1

# every rtl/<top>.f is one shipped build whose top module is <top>
BUILDS      := $(basename $(notdir $(wildcard rtl/tm_*.f)))

# every dv/tests/<suite>/suite.cfg is one cocotb suite
SUITES      := $(patsubst dv/tests/%/suite.cfg,%,$(wildcard dv/tests/*/suite.cfg))

VERILATOR   ?= verilator
SLANG       ?= slang
RUMUR       ?= rumur
MODEL_CC    ?= cc

.PHONY: all ci ci-steps lint test test-models test-suites elab coverage formal model mutants ci-mutants \
        mutants-equiv clean list
all: lint test elab

# The continuous-integration set. Its steps run side by side and share JOBS
# job slots through make's jobserver, which every runner below takes part in.
# The mutants wait for the unmutated suites.
ci:
	$(MAKE) -j$(JOBS) --output-sync=target ci-steps
	python3 dv/lib/ci_total.py $(BUILD)/summary.txt $(SUITES)

ci-steps: lint test elab coverage formal ci-mutants

list:
	@echo "builds: $(BUILDS)"
	@echo "suites: $(SUITES)"

# -----------------------------------------------------------------------------
# lint
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall -Irtl/include rtl/lint/verilator.vlt -F rtl/$*.f --top-module $*
	$(SLANG) -q -Irtl/include -F rtl/$*.f --top $*

# -----------------------------------------------------------------------------
# test
# -----------------------------------------------------------------------------
JOBS        ?= $(shell nproc)

# A suite whose tests took longer than SHARD_SECONDS in all, by the times
# recorded for each simulator, runs as several shards of whole tests. The
# coverage run takes the simulator's time of a suite that it has no time for.
TEST_TIMES    := dv/lib/times_test.txt
COV_TIMES     := dv/lib/times_coverage.txt
SHARD_SECONDS ?= 300

test: test-models test-suites

test-suites:
	python3 dv/lib/run_suites.py --runner "$(COCOTB_RUN)" --build $(BUILD) --seed $(SEED) --jobs $(JOBS) \
	    --times $(TEST_TIMES) --shard-seconds $(SHARD_SECONDS) $(COV_SUITES)

test-models:
	python3 -m pytest -q dv/model dv/lib/test_check_results.py dv/lib/test_suite_lists.py
	cd dv/tests/dup_table && python3 -m pytest -q bench_selfcheck.py
	cd dv/tests/top_phc && python3 -m pytest -q bench_selfcheck.py
	cd dv/tests/top_pdelay && python3 -m pytest -q bench_selfcheck.py
	cd dv/tests/pdelay && python3 -m pytest -q ref_selfcheck.py

test-%:
	@mkdir -p $(BUILD)
	$(COCOTB_RUN) dv/tests/$* $(BUILD)/test/$* $(SEED)

# long random mix at the top level (outside CI): SOAK_SEED picks the traffic, SOAK_ROUNDS its length
SOAK_SEED   ?= 1
SOAK_ROUNDS ?= 40

.PHONY: soak
soak:
	@mkdir -p $(BUILD)
	TM_SOAK=$(SOAK_SEED) TM_SOAK_ROUNDS=$(SOAK_ROUNDS) COCOTB_TEST_FILTER=test_random_soak \
	    $(COCOTB_RUN) dv/tests/top_mix $(BUILD)/soak/$(SOAK_SEED) $(SEED)

# -----------------------------------------------------------------------------
# coverage: every suite on Verilator, merged line, branch and cover-point figures
# -----------------------------------------------------------------------------
COV_RUN     := env TM_VERILATOR_MODELS=$(BUILD)/coverage/model bash dv/lib/verilator_sim.sh
COV_LIMIT   := 90

# without recorded times the long suites go first in this order
COV_FIRST   := $(foreach suite,top_redbox_pair top_quadbox_pair top_danp top_dup_grid top_modes top_servo \
               top_supervision top_errors top_smoke dup_table switch top_forwarding top_cover,$(filter $(suite),$(SUITES)))
COV_SUITES  := $(COV_FIRST) $(filter-out $(COV_FIRST),$(SUITES))

coverage:
	rm -rf $(BUILD)/coverage/run
	python3 dv/lib/run_suites.py --runner "$(COV_RUN)" --models --build $(BUILD)/coverage/run --seed $(SEED) \
	    --jobs $(JOBS) --times $(COV_TIMES) --times $(TEST_TIMES) --shard-seconds $(SHARD_SECONDS) \
	    $(COV_SUITES); run=$$?; \
	python3 dv/lib/coverage_report.py --runs $(BUILD)/coverage/run/test --out $(BUILD)/coverage \
	    --exclusions dv/coverage_exclusions.txt --testplan doc/testplan.rst --threshold $(COV_LIMIT) \
	    $(SUITES) && exit $$run

cov-%:
	@mkdir -p $(BUILD)
	$(COV_RUN) dv/tests/$* $(BUILD)/coverage/run/test/$* $(SEED)

# outside CI: the test times of the last test and coverage runs, for the shards
.PHONY: suite-times
suite-times:
	python3 dv/lib/run_suites.py --record-times $(TEST_TIMES) --build $(BUILD) $(SUITES)
	python3 dv/lib/run_suites.py --record-times $(COV_TIMES) --build $(BUILD)/coverage/run $(SUITES)

# outside CI: each test of the test plan alone must hit its cover points
.PHONY: coverage-tests
coverage-tests:
	rm -rf $(BUILD)/coverage/by_test
	PYTHONPATH=dv/lib python3 dv/lib/cover_by_test.py --runner "$(COV_RUN)" --build $(BUILD)/coverage/by_test \
	    --testplan doc/testplan.rst --seed $(SEED) --jobs $(JOBS)

# -----------------------------------------------------------------------------
# elab
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(ELAB_RUN) rtl/$*.f $*

# -----------------------------------------------------------------------------
# formal: every dv/formal/*.sby, each task with its own time limit
# -----------------------------------------------------------------------------
FORMAL_JOBS    ?= 3
FORMAL_TIMEOUT ?= 300
FORMAL_FIRST   := dup_table,buffer_one_writer,buffer_writers,egress_local,sup_sweep,egress

formal:
	python3 dv/formal/run_formal.py --folder dv/formal --build $(BUILD)/formal \
	    --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) --first $(FORMAL_FIRST)

# -----------------------------------------------------------------------------
# synth (outside CI): every unit, then the top once its file list exists
# -----------------------------------------------------------------------------
.PHONY: synth
synth:
	$(SYNTH_RUN) all $(BUILD)/syn $(filter-out tm_common tm_hsr_engine,$(BUILDS)) $(filter tm_hsr_engine,$(BUILDS))

synth-%:
	$(SYNTH_RUN) unit rtl/$*.f $* $(BUILD)/syn/$*

# -----------------------------------------------------------------------------
# layout and netlist checks (outside CI), one layout at a time
# -----------------------------------------------------------------------------
# units laid out whole, tm_host_regs among them past 40,000 cells
PNR_UNITS   := tm_axis_tx tm_axis_rx tm_parser tm_phc tm_mac_rx tm_mac_tx tm_frame_edit tm_tc_edit \
               tm_pdelay tm_fwd tm_host_regs tm_servo tm_supervision

# The other blocks past 40,000 cells, each at one size: VARIANT_<unit> names
# the size and SETTINGS_<variant> its defines or parameters. The switch buffer
# shrinks to 512 cells, alone and in the top. The duplicate table is laid out
# whole.
PNR_LARGE              := tm_dup_table tm_switch tm_hsr_engine
VARIANT_tm_dup_table   := full
VARIANT_tm_switch      := ncell512
VARIANT_tm_hsr_engine  := ncell512
SETTINGS_full          :=
SETTINGS_ncell512      := -D TM_NCELL=512 -D TM_CELL_W=9

large_dir  = $(BUILD)/pnr/$(1)_$(VARIANT_$(1))
LARGE_DIRS := $(foreach unit,$(PNR_LARGE),$(unit)_$(VARIANT_$(unit)))

PNR_TABLE   := python3 syn/pnr/read_reports.py --table $(BUILD)/pnr
PNR_STAMP   := $(BUILD)/pnr/started

# shell loops that set status on a failure and go on
LAYOUT_UNITS = for unit in $(PNR_UNITS); do $(PNR_RUN) $$unit $(BUILD)/pnr/$$unit || status=1; done;
LAYOUT_LARGE = $(foreach unit,$(PNR_LARGE),$(PNR_RUN) $(unit) $(call large_dir,$(unit)) $(VARIANT_$(unit)) \
               $(SETTINGS_$(VARIANT_$(unit))) || status=1;)
EQUIV_UNITS  = for unit in $(PNR_UNITS); do $(EQUIV_NETLIST_RUN) $$unit $(BUILD)/pnr/$$unit || status=1; done;
EQUIV_LARGE  = $(foreach unit,$(PNR_LARGE),$(EQUIV_NETLIST_RUN) $(unit) $(call large_dir,$(unit)) $(VARIANT_$(unit)) \
               || status=1;)

# Every layout, then the proof of every routed netlist, then the netlist
# simulations. Each step runs even when an earlier one failed, and the table
# fails on any row that failed, did not run or is older than this run.
.PHONY: pnr pnr-large netlist-equiv netlist-equiv-large
pnr:
	@mkdir -p $(BUILD)/pnr; touch $(PNR_STAMP); status=0; \
	$(LAYOUT_UNITS) $(LAYOUT_LARGE) $(EQUIV_UNITS) $(EQUIV_LARGE) \
	$(MAKE) --no-print-directory -k netlist-sim || status=1; \
	echo; $(PNR_TABLE) --check --since $(PNR_STAMP) --netlist $(BUILD)/netlist $(PNR_UNITS) $(LARGE_DIRS) || status=1; \
	exit $$status

pnr-%:
	$(PNR_RUN) $* $(BUILD)/pnr/$*

pnr-large:
	@status=0; $(LAYOUT_LARGE) $(PNR_TABLE) $(LARGE_DIRS); exit $$status

pnr-large-%:
	$(PNR_RUN) $* $(call large_dir,$*) $(VARIANT_$*) $(SETTINGS_$(VARIANT_$*))

netlist-equiv:
	@status=0; $(EQUIV_UNITS) $(PNR_TABLE) $(PNR_UNITS); exit $$status

netlist-equiv-%:
	$(EQUIV_NETLIST_RUN) $* $(BUILD)/pnr/$*

netlist-equiv-large:
	@status=0; $(EQUIV_LARGE) $(PNR_TABLE) $(LARGE_DIRS); exit $$status

netlist-equiv-large-%:
	$(EQUIV_NETLIST_RUN) $* $(call large_dir,$*) $(VARIANT_$*)

# synthesized full-size top, simulated from an unknown start
NETLIST_TOP := $(BUILD)/netlist/tm_hsr_engine/tm_hsr_engine.v

.PHONY: netlist-sim netlist-sim-smoke netlist-sim-reset
netlist-sim: netlist-sim-smoke netlist-sim-reset

# A setup miss keeps the netlist for simulation. Any other failure removes
# it, so that a later make does not take it as up to date.
$(NETLIST_TOP): rtl/tm_hsr_engine.f $(wildcard rtl/*/*.v rtl/include/*.vh) syn/constraints.sdc $(wildcard tools/synth.*)
	$(SYNTH_RUN) unit rtl/tm_hsr_engine.f tm_hsr_engine $(@D) || \
	    grep -q '^result violated' $(@D)/summary.txt || { rm -f $@; exit 1; }

netlist-sim-smoke: $(NETLIST_TOP)
	$(NETLIST_SIM_RUN) $(NETLIST_TOP) tm_hsr_engine dv/tests/top_smoke test_top_smoke $(BUILD)/netlist/smoke $(SEED)

netlist-sim-reset: $(NETLIST_TOP)
	$(NETLIST_SIM_RUN) $(NETLIST_TOP) tm_hsr_engine dv/netlist test_reset_x $(BUILD)/netlist/reset $(SEED)

# -----------------------------------------------------------------------------
# model (outside CI)
# -----------------------------------------------------------------------------
MODELS      := $(basename $(notdir $(wildcard dv/murphi/*.m)))

model: $(addprefix model-,$(MODELS))

model-%:
	@mkdir -p $(BUILD)/model
	$(RUMUR) --output $(BUILD)/model/$*.c dv/murphi/$*.m
	$(MODEL_CC) -std=c11 -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout 300 $(BUILD)/model/$*

# -----------------------------------------------------------------------------
# mutants
# -----------------------------------------------------------------------------
# MUTANTS_FLAGS=--record writes the killing test into rows whose test is '*'
MUTANTS_FLAGS ?=

MUTANTS_RUN    = python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants \
                 --runner "$(COCOTB_RUN)" --summary $(BUILD)/summary.txt --jobs $(JOBS) $(MUTANTS_FLAGS)

mutants:
	$(MUTANTS_RUN)

ci-mutants: test
	$(MUTANTS_RUN)

# equivalence proofs of surviving mutants (outside CI); needs the mutated copies of make mutants
EQY         ?= eqy
EQUIV       := $(basename $(notdir $(wildcard dv/mutants/equiv/*.eqy)))

mutants-equiv: $(addprefix equiv-,$(EQUIV))

equiv-%:
	@test -d $(BUILD)/mutants/$* || { echo "run make mutants first: no $(BUILD)/mutants/$*"; exit 1; }
	rm -rf $(BUILD)/equiv/$*
	sed 's|build/mutants/|$(BUILD)/mutants/|' dv/mutants/equiv/$*.eqy > $(BUILD)/equiv-$*.eqy
	$(EQY) -d $(BUILD)/equiv/$* -f $(BUILD)/equiv-$*.eqy
	python3 dv/mutants/proof_stamp.py $*

clean:
	rm -rf $(BUILD)
