OUT ?= ../../build/model
CASES ?= ../tests/cases
LFR_P ?= 0.05
LFR_SAMPLES ?= 20000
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

# One run per generated code. Every run is made before the verdict.
lfr: $(OUT)/lbo_lfr
	@status=0; for dir in $(CASES)/*/*/; do \
	  $(OUT)/lbo_lfr $$dir $(LFR_P) $(LFR_SAMPLES) || status=1; \
	done; exit $$status
