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

.PHONY: all ci lint test test-models elab coverage formal model mutants mutants-equiv clean list
all: lint test elab

# the continuous-integration set
ci: lint test elab coverage formal mutants
	python3 dv/lib/ci_total.py $(BUILD)/summary.txt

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

test: test-models
	python3 dv/lib/run_suites.py --runner "$(COCOTB_RUN)" --build $(BUILD) --seed $(SEED) --jobs $(JOBS) $(SUITES)

test-models:
	python3 -m pytest -q dv/model
	cd dv/tests/dup_table && python3 -m pytest -q bench_selfcheck.py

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

# the long suites go first, and the two top-level models are built side by side
COV_FIRST   := $(foreach suite,top_errors top_smoke dup_table switch top_forwarding top_cover,$(filter $(suite),$(SUITES)))
COV_SUITES  := $(COV_FIRST) $(filter-out $(COV_FIRST),$(SUITES))

coverage:
	rm -rf $(BUILD)/coverage/run
	python3 dv/lib/run_suites.py --runner "$(COV_RUN)" --build $(BUILD)/coverage/run --seed $(SEED) \
	    --jobs $(JOBS) $(COV_SUITES); run=$$?; \
	python3 dv/lib/coverage_report.py --runs $(BUILD)/coverage/run/test --out $(BUILD)/coverage \
	    --exclusions dv/coverage_exclusions.txt --testplan doc/testplan.rst --threshold $(COV_LIMIT) \
	    $(SUITES) && exit $$run

cov-%:
	@mkdir -p $(BUILD)
	$(COV_RUN) dv/tests/$* $(BUILD)/coverage/run/test/$* $(SEED)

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

formal:
	python3 dv/formal/run_formal.py --folder dv/formal --build $(BUILD)/formal \
	    --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

# -----------------------------------------------------------------------------
# synth (outside CI): every unit, then the top once its file list exists
# -----------------------------------------------------------------------------
.PHONY: synth
synth:
	$(SYNTH_RUN) all $(BUILD)/syn $(filter-out tm_common tm_hsr_engine,$(BUILDS)) $(filter tm_hsr_engine,$(BUILDS))

synth-%:
	$(SYNTH_RUN) unit rtl/$*.f $* $(BUILD)/syn/$*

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

mutants:
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants \
	    --runner "$(COCOTB_RUN)" --summary $(BUILD)/summary.txt --jobs $(JOBS) $(MUTANTS_FLAGS)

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
