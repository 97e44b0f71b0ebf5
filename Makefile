# Lempa-BPOSD build and test targets. Tool commands live in tools/flow.mk.

include tools/flow.mk

BUILDS := small layout full
JOBS ?= $(shell nproc)
OUT := build

.PHONY: ci lint elab test test-model test-unit test-top lfr synth synth-unit clean

ci: lint test elab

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
	cd rtl && $(ELAB_CHECK) --top lbo_top --ours models/fakeram7_64x256.sv \
	  --ours models/fakeram7_256x256.sv --ours models/fakeram7_128x64.sv -f lbo_$*.f

# TESTS
test: test-model test-unit test-top

test-model:
	@mkdir -p $(OUT)/model
	gcc -O2 -Wall -Wextra -DLBO_MODEL_STANDALONE -o $(OUT)/model/lbo_model_test \
	  dv/model/lbo_model_test.c dv/model/lbo_model.c -lm
	$(OUT)/model/lbo_model_test dv/tests/cases

test-unit:
	bash tools/run_tests.sh unit dv/tests/unit_tests.txt $(JOBS)

test-top:
	bash tools/run_tests.sh top dv/tests/tests.txt $(JOBS)

# LOGICAL FAILURE RATE AGAINST THE DOUBLE-PRECISION BUILD
lfr:
	@mkdir -p $(OUT)/model
	$(MAKE) -C dv/model OUT=$(abspath $(OUT))/model lfr

# SYNTHESIS AND TIMING, FULL SIZE
SYNTH_BUILD ?= full
UNIT ?= lbo_top

synth:
	$(MAKE) synth-unit UNIT=lbo_top SYNTH_BUILD=full

synth-unit:
	@mkdir -p $(OUT)/synth/$(SYNTH_BUILD)_$(UNIT)
	THREADS=$(JOBS) $(SYNTH_RUN) $(SYNTH_BUILD) $(UNIT) $(OUT)/synth/$(SYNTH_BUILD)_$(UNIT) \
	  > $(OUT)/synth/$(SYNTH_BUILD)_$(UNIT)/log.txt 2>&1
	@cat $(OUT)/synth/$(SYNTH_BUILD)_$(UNIT)/summary.txt

clean:
	rm -rf $(OUT)
