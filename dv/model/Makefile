OUT ?= ../../build/model
CASES ?= ../tests/cases
LFR_P ?= 0.05
LFR_SAMPLES ?= 20000
LFR_JOBS ?= 2
CFLAGS = -O2 -Wall -Wextra -DLBO_MODEL_STANDALONE

.PHONY: all test lfr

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

# LOGICAL FAILURES, ONE RUN PER CASE FOLDER
# Runs go LFR_JOBS at a time, and the full build's folders sort first, so the
# longest runs start first. Every run ends before the verdict, and a folder
# that does not load fails.
lfr: $(OUT)/lbo_lfr
	@rm -rf $(OUT)/lfr && mkdir -p $(OUT)/lfr
	@status=0; \
	printf '%s\n' $(CASES)/*/*/ | xargs -P $(LFR_JOBS) -I{} sh -c 'dir={}; \
	  log=$(OUT)/lfr/$$(basename $$(dirname $$dir))_$$(basename $$dir).log; \
	  $(OUT)/lbo_lfr $$dir $(LFR_P) $(LFR_SAMPLES) > $$log 2>&1' || status=1; \
	cat $(OUT)/lfr/*.log; exit $$status
