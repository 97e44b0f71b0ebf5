# Lempa-BPOSD build and test targets. Tool commands live in tools/flow.mk.

include tools/flow.mk

BUILDS := small layout full

# RAM MACROS
# The layout config lists the macros, and synthesis, the read check and the
# equivalence check take the same list from it.
RAM_MACROS := $(shell MAKEFLAGS= $(MAKE) -s --no-print-directory -f syn/config.mk \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk --eval 'print-macros: ; @echo $$(MACROS)' print-macros)

JOBS ?= $(shell nproc)
OUT := build

.PHONY: ci ci-steps python-env lint elab formal mutants coverage test test-model test-lfr test-unit test-top test-mixed lfr lfr-large synth synth-unit pnr pnr-unit equiv gates clean

# CI
# The steps run side by side under one make job server of JOBS slots. Every
# script takes a slot for each of its jobs and lends its own slot back while it
# waits, so the cores stay busy until the last step ends. -k lets every step
# finish and print its verdict, and make still fails if any step fails.
ci:
	+@$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target ci-steps

ci-steps: formal mutants coverage test lint elab

# PYTHON ENVIRONMENT
# The generator and the scripts run in a virtual environment of their own, because pip
# refuses to install into a Python that the distribution manages.
PYTHON_PACKAGES := numpy galois stim==1.16.0
HOST_PYTHON ?= python3
VENV := $(OUT)/venv
PYTHON := $(abspath $(VENV))/bin/python

python-env: $(VENV)/ready

$(VENV)/ready:
	rm -rf $(VENV)
	$(HOST_PYTHON) -m venv $(VENV)
	$(PYTHON) -m pip install --quiet --no-cache-dir --disable-pip-version-check $(PYTHON_PACKAGES)
	touch $@

# The logical-failure runs generate their soft samples, so they find the environment
# first on their path. The tests, coverage and mutants run only Python of the standard
# library (the table compiler of the mixed test's grown codes and the report scripts), so
# they take the system's python3.
PYTHON_TARGETS := lfr lfr-large
$(PYTHON_TARGETS): export PATH := $(abspath $(VENV))/bin:$(PATH)
$(PYTHON_TARGETS): | $(VENV)/ready

# LINT
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(OUT)
	verilator --lint-only -Wall -Wno-fatal lint/verilator.vlt -F rtl/lbo_$*.f -F rtl/lbo_sim_models.f \
	  --top-module lbo_top 2>&1 | tee $(OUT)/lint_$*.log; \
	  ! grep -q '^%\(Warning\|Error\)' $(OUT)/lint_$*.log
	slang --top lbo_top -F rtl/lbo_$*.f -F rtl/lbo_sim_models.f

# SYNTHESIS READ CHECK
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(OUT)
	cd rtl && $(ELAB_CHECK) lbo_$*.f

# FORMAL, JOB PATH OF THE SMALL BUILD AND THE SECDED CODE
# Bounded proofs; dv/formal/README.rst gives each depth. Tasks named ecc_*
# are in lbo_ecc.sby, the others in lbo_job.sby. The longest tasks are listed
# first, because make starts them in this order.
FORMAL_TASKS := reach memory record carry carry_cover release_step ownership release fallback ecc_wide ecc_narrow
FORMAL_JOBS ?= $(JOBS)
FORMAL_RESULTS := $(addprefix $(OUT)/formal/,$(addsuffix .result,$(FORMAL_TASKS)))

# A make that already has a job server shares it with the tasks.
formal:
	@mkdir -p $(OUT)/formal && rm -f $(FORMAL_RESULTS)
	+@case " $$MAKEFLAGS " in *jobserver-auth*) jobs= ;; *) jobs=-j$(FORMAL_JOBS) ;; esac; \
	  $(MAKE) --no-print-directory $$jobs $(FORMAL_RESULTS)
	@cat $(FORMAL_RESULTS) | tee $(OUT)/formal/summary.txt
	@pass=$$(grep -c '^PASS' $(OUT)/formal/summary.txt); \
	  fail=$$(( $(words $(FORMAL_TASKS)) - pass )); \
	  echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# Every task shares the cores with the rest of make ci. Reach, which keeps
# smtbmc because it proves covers, ran 47 minutes on a machine that also ran
# other work, so a task is stopped, and fails, only after 110.
FORMAL_TIMEOUT ?= 6600

$(OUT)/formal/%.result:
	@case $* in ecc_*) file=lbo_ecc.sby ;; *) file=lbo_job.sby ;; esac; \
	  if cd dv/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(OUT))/formal/$* $$file $* \
	  > $(abspath $(OUT))/formal/$*.log 2>&1; then echo "PASS $*"; else echo "FAIL $*"; fi > $(abspath $@)

# LINE, BRANCH AND COVER-POINT COVERAGE, SMALL BUILD
COV_JOBS ?= $(JOBS)

coverage:
	bash tools/coverage.sh $(COV_JOBS)

# MUTANTS, DELIBERATE ONE-LINE TEST BUGS ON COPIES OF THE RTL
mutants:
	JOBS=$(JOBS) bash tools/mutants.sh

# TESTS
test: test-model test-lfr test-unit test-top

test-model:
	@mkdir -p $(OUT)/model
	gcc -O2 -Wall -Wextra -DLBO_MODEL_STANDALONE -o $(OUT)/model/lbo_model_test \
	  dv/model/lbo_model_test.c dv/model/lbo_model.c -lm
	$(OUT)/model/lbo_model_test dv/tests/cases

test-unit:
	bash tools/run_tests.sh unit dv/tests/unit_tests.txt $(JOBS)

test-top:
	bash tools/run_tests.sh top dv/tests/tests.txt $(JOBS)

# MIXED TEST ON MANY SEEDS, OUTSIDE CI
# Prints the event and phase bins that no seed hit, then fails if a seed failed that is not
# a known failure.
SEEDS ?= 200
MIXED_BUILD ?= small
MIXED_JOBS ?= 3
MIXED_OUT := $(OUT)/mixed_$(MIXED_BUILD)

test-mixed:
	@mkdir -p $(MIXED_OUT)
	@rm -f $(MIXED_OUT)/*.log
	@seq 1 $(SEEDS) | sed 's/^/$(MIXED_BUILD) mixed /' > $(MIXED_OUT)/list.txt
	@TEST_OUT=$(abspath $(MIXED_OUT)) bash tools/run_tests.sh top $(MIXED_OUT)/list.txt $(MIXED_JOBS) \
	  > $(MIXED_OUT)/run.txt; status=$$?; \
	  grep -v '^PASS' $(MIXED_OUT)/run.txt; \
	  cat $(MIXED_OUT)/top_$(MIXED_BUILD)_mixed_*.log | awk '$$1 == "MEASURE" && $$3 ~ /^landed_/ \
	    { sub(/^landed_/, "", $$3); hits[$$3] += $$4 } \
	    END { n = 0; for (b in hits) if (b !~ /_done$$/) { n++; if (hits[b] == 0) print "UNHIT " b; \
	      else hit++ } print hit + 0 " of " n " event and phase bins hit" }'; \
	  exit $$status

# LOGICAL FAILURE RATE AGAINST THE DOUBLE-PRECISION BUILD
test-lfr: lfr

LFR_JOBS ?= $(JOBS)

lfr lfr-large:
	@mkdir -p $(OUT)/model
	$(MAKE) -C dv/model OUT=$(abspath $(OUT))/model LFR_JOBS=$(LFR_JOBS) PYTHON=$(PYTHON) $@

# SYNTHESIS AND TIMING, FULL SIZE
SYNTH_BUILD ?= full
UNIT ?= lbo_top
FLOW_OUT := $(OUT)/flow
FLOW_THREADS ?= 3

synth:
	$(MAKE) synth-unit UNIT=lbo_top SYNTH_BUILD=full

synth-unit:
	@mkdir -p $(FLOW_OUT)/synth/$(SYNTH_BUILD)_$(UNIT)
	THREADS=$(FLOW_THREADS) $(SYNTH_RUN) $(SYNTH_BUILD) $(UNIT) $(FLOW_OUT)/synth/$(SYNTH_BUILD)_$(UNIT) \
	  > $(FLOW_OUT)/synth/$(SYNTH_BUILD)_$(UNIT)/log.txt 2>&1
	@cat $(FLOW_OUT)/synth/$(SYNTH_BUILD)_$(UNIT)/summary.txt

# LAYOUT OF THE 128 x 64 BUILD
# pnr lays out lbo_top whole and flat, every RAM macro placed beside its
# users, and proves the routed netlist against the RTL. pnr-unit lays out the
# eight units one at a time from the same config and SDC (UNIT= picks one).
PNR_UNITS ?= lbo_ingress lbo_job_seq lbo_egress lbo_regs lbo_code_store lbo_bp_engine \
  lbo_osd_engine lbo_time_ref
PNR_UNIT_LIST = $(if $(filter command line environment,$(origin UNIT)),$(UNIT),$(PNR_UNITS))

pnr:
	THREADS=$(FLOW_THREADS) $(PNR_RUN) lbo_top $(FLOW_OUT)/pnr/lbo_top

pnr-unit:
	@fail=0; for unit in $(PNR_UNIT_LIST); do \
	  THREADS=$(FLOW_THREADS) $(PNR_RUN) $$unit $(FLOW_OUT)/pnr/$$unit > /dev/null || fail=1; \
	done; \
	for unit in $(PNR_UNIT_LIST); do \
	  echo "== $$unit"; cat $(FLOW_OUT)/pnr/$$unit/summary.txt 2>/dev/null || echo "not run"; \
	done; \
	exit $$fail

equiv:
	THREADS=$(FLOW_THREADS) $(PNR_RUN) $(UNIT) $(FLOW_OUT)/pnr/$(UNIT) equiv

# GATE-LEVEL CHECKS OF THE SMALL BUILD
# The netlist runs the smoke test and a reset from unknown state.
gates:
	$(GATES_RUN) $(OUT)/gates

clean:
	rm -rf $(OUT)
