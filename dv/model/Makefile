OUT ?= ../../build/model
CASES ?= ../tests/cases
LFR_P ?= 0.05
LFR_SAMPLES ?= 20000
LFR_JOBS ?= 2
PYTHON ?= python3
CFLAGS = -O2 -Wall -Wextra -DLBO_MODEL_STANDALONE

.PHONY: all test lfr lfr-large

all: $(OUT)/lbo_model_test $(OUT)/lbo_lfr

$(OUT)/lbo_model_fx.o: lbo_model.c lbo_model.h
	@mkdir -p $(OUT)
	gcc $(CFLAGS) -c -o $@ lbo_model.c

$(OUT)/lbo_model_dbl.o: lbo_model.c lbo_model.h
	@mkdir -p $(OUT)
	gcc $(CFLAGS) -DLBO_MODEL_DOUBLE -c -o $@ lbo_model.c

$(OUT)/lbo_model_test: lbo_model_test.c $(OUT)/lbo_model_fx.o
	gcc $(CFLAGS) -o $@ $^ -lm

$(OUT)/lbo_lfr: lbo_lfr.c $(OUT)/lbo_model_fx.o $(OUT)/lbo_model_dbl.o
	gcc $(CFLAGS) -o $@ $^ -lm

test: $(OUT)/lbo_model_test
	$(OUT)/lbo_model_test $(CASES)

# LOGICAL FAILURES
# Each flooding folder gets the flat run at LFR_P, three runs on its erasure samples (the
# map, suffix _map, the map withheld, _withheld, and the map with the scaling schedule,
# _schedule) and a run of the flat samples in cluster mode (_cluster), which also decodes
# them with OSD-CS. A layered folder (NAME_gG) gets one run of the flat samples with its
# layers, which also decodes them by flooding, both at 32 iterations. The folders of
# LFR_SOFT_CASES add a run on their soft readout samples (_soft), which also decodes them
# against the baseline of one mu for every check, and those of LFR_ORDER_CASES add the flat
# samples under the exhaustive sweep of order 3 and 4 at lambda 16 (_order3, _order4).
# Runs go LFR_JOBS at a time, and the full build's folders sort first, so the longest runs
# start first. Under a make job server each run also waits for a slot of its own, and the
# target lends its own slot back while they go. Every run ends before the verdict, and a
# folder that does not load fails. A run listed as "lfr BUILD NAME" in KNOWN is a known
# failure: it is reported as XFAIL and does not fail the target, and a listed run that
# passes is reported as XPASS. A folder without params.txt, such as the cluster/ and large/
# folders of the top-level tests, is passed over.
KNOWN ?= ../tests/known_failures.txt
LFR_MODES = flat map withheld schedule cluster
LFR_SOFT_CASES ?= full/hgp full/qc256 layout/hgp layout/qc64
LFR_ORDER_CASES ?= full/hgp full/qc256 layout/hgp layout/qc64

# LARGE MATRICES
# Each listed folder gets only the flat run, at its own p (CASE:P), because at LFR_P a code of
# 4,096 columns and 256 checks fails on nearly every sample. A run on a code above N_OSD also
# prints the count of the double build with OSD over every column. These runs take the target
# lfr-large, because one of them takes about as long as all the others together, and lfr
# leaves their folders out.
LFR_LARGE ?= full/hgp4096:0.001
LFR_SET ?= normal
LFR_DIR = $(OUT)/$(if $(filter large,$(LFR_SET)),lfr_large,lfr)

# SOFT SAMPLES
# The generator writes the soft samples of every listed case from their fixed seeds.
SOFT = $(abspath $(OUT))/soft

$(SOFT)/done: ../gen/lbo_codegen.py ../gen/lbo_tables.py
	@mkdir -p $(SOFT)
	cd ../.. && $(PYTHON) dv/gen/lbo_codegen.py --soft-out $(SOFT) > $(SOFT)/generator.log
	@touch $@

# WINDOW SHOTS
# A window code has three folders, NAME_first, NAME_steady and NAME_last, each with a
# window.txt. The first-window folder gets one run (window), which decodes the shots of the
# code window by window with the carry, and the other two get none. The generator writes the
# shots from the code's fixed seed. The window runs of the builds in LFR_WINDOW_LARGE take
# lfr-large, because a full-build run takes 10 to 34 minutes.
LFR_WINDOW_LARGE ?= full
WINDOW_SHOTS = $(abspath $(OUT))/window
WINDOW_CODES := $(patsubst $(CASES)/%_first/window.txt,%,$(wildcard $(CASES)/*/*_first/window.txt))
WINDOW_LARGE := $(filter $(addsuffix /%,$(LFR_WINDOW_LARGE)),$(WINDOW_CODES))
WINDOW_SET = $(if $(filter large,$(LFR_SET)),$(WINDOW_LARGE),$(filter-out $(WINDOW_LARGE),$(WINDOW_CODES)))

$(WINDOW_SHOTS)/%/shots.txt: ../gen/lbo_window_cases.py ../gen/lbo_codegen.py ../gen/lbo_tables.py
	@mkdir -p $(dir $@)
	cd ../.. && $(PYTHON) dv/gen/lbo_window_cases.py --shots-out $(WINDOW_SHOTS) --window $* \
	  > $(dir $@)generator.log

lfr-large:
	$(MAKE) --no-print-directory lfr LFR_SET=large

lfr: $(OUT)/lbo_lfr $(SOFT)/done $(foreach code,$(WINDOW_SET),$(WINDOW_SHOTS)/$(code)/shots.txt)
	@rm -rf $(LFR_DIR) && mkdir -p $(LFR_DIR)
	@server=$$(printf '%s\n' $$MAKEFLAGS | sed -n 's/^--jobserver-auth=fifo://p'); \
	[ -z "$$server" ] || printf + > "$$server"; \
	{ for dir in $(CASES)/*/*/; do \
	    if [ -f $$dir/window.txt ]; then \
	      for code in $(WINDOW_SET); do [ "$$dir" = "$(CASES)/$${code}_first/" ] && echo "$$dir window"; done; \
	      continue; \
	    fi; \
	    [ -f $${dir}params.txt ] || continue; \
	    large=; \
	    for entry in $(LFR_LARGE); do \
	      [ "$$dir" = "$(CASES)/$${entry%:*}/" ] && large=$${entry#*:}; \
	    done; \
	    case $$dir in \
	      *_g[1-8]/) [ $(LFR_SET) = normal ] && echo "$$dir layered";; \
	      *) if [ -n "$$large" ]; then [ $(LFR_SET) = large ] && echo "$$dir large $$large"; \
	         elif [ $(LFR_SET) = normal ]; then for mode in $(LFR_MODES); do echo "$$dir $$mode"; done; fi;; \
	    esac; \
	  done; \
	  [ $(LFR_SET) = normal ] || exit 0; \
	  for case in $(LFR_SOFT_CASES); do echo "$(CASES)/$$case/ soft"; done; \
	  for case in $(LFR_ORDER_CASES); do echo "$(CASES)/$$case/ order3"; echo "$(CASES)/$$case/ order4"; done; } | \
	  sort | LFR_SERVER=$$server xargs -P $(LFR_JOBS) -L 1 bash -c 'dir=$$0; mode=$$1; large_p=$$2; \
	  build=$$(basename $$(dirname $$dir)); name=$$(basename $$dir); run=$${build}_$$name; \
	  case $$mode in \
	    flat) args="$(LFR_P) $(LFR_SAMPLES)";; \
	    large) args="$$large_p $(LFR_SAMPLES)";; \
	    layered) args="layered $(LFR_P) $(LFR_SAMPLES)";; \
	    cluster) run=$${run}_$$mode; args="cluster $(LFR_P) $(LFR_SAMPLES)";; \
	    soft) run=$${run}_$$mode; args="soft $(SOFT)/$$build/$$name/soft.txt";; \
	    order*) run=$${run}_$$mode; args="order $${mode#order} $(LFR_P) $(LFR_SAMPLES)";; \
	    window) run=$${build}_$${name%_first}; args="window $(WINDOW_SHOTS)/$$build/$${name%_first}/shots.txt";; \
	    *) run=$${run}_$$mode; args=$$mode;; \
	  esac; \
	  log=$(LFR_DIR)/$$run.log; \
	  [ -z "$$LFR_SERVER" ] || IFS= read -r -n 1 -d "" token < "$$LFR_SERVER"; \
	  $(OUT)/lbo_lfr $$dir $$args > $$log 2>&1; echo $$? > $$log.rc; \
	  [ -z "$$LFR_SERVER" ] || printf %s "$$token" > "$$LFR_SERVER"' || true; \
	[ -z "$$server" ] || dd if="$$server" bs=1 count=1 status=none > /dev/null
	@cat $(LFR_DIR)/*.log
	@passed=0; failed=0; known=0; \
	for rc in $(LFR_DIR)/*.log.rc; do \
	  run=$$(basename $$rc .log.rc); build=$${run%%_*}; name=$${run#*_}; \
	  listed=0; grep -qs "^lfr $$build $$name\( \|$$\)" $(KNOWN) && listed=1; \
	  if [ "$$(cat $$rc)" = 0 ]; then \
	    passed=$$((passed + 1)); [ $$listed = 1 ] && echo "XPASS lfr $$build $$name"; \
	  elif [ $$listed = 1 ]; then \
	    known=$$((known + 1)); echo "XFAIL lfr $$build $$name (known issue)"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL lfr $$build $$name"; \
	  fi; \
	done; \
	echo "$$known known failures, listed in dv/tests/known_failures.txt"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
