# C reference model: self-tests, Python cross-checks, threshold and bound runs
MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -std=c99 -D_POSIX_C_SOURCE=200809L -Wall -Wextra -fPIC
MODEL_SRCS := $(addprefix $(MODEL_DIR)/,cgf_gf.c cgf_code.c cgf_dec.c cgf_rs.c cgf_stream.c cgf_regen.c)
MODEL_HDRS := $(MODEL_DIR)/cgf_model.h

# Threshold run: seeded blocks 0..N-1 on a BER grid of MODEL_STEP, bisected between grid points LOW and HIGH
MODEL_SEED ?= 1
MODEL_BLOCKS ?= 2000
MODEL_STEP ?= 1e-5
MODEL_LOW ?= 1
MODEL_HIGH ?= 600
MODEL_THREADS ?= 4

# Grid point of the committed threshold (reverting on, seven iterations)
MODEL_THRESHOLD_GRID ?= 376

MODEL_DPI_SRCS := $(MODEL_SRCS) $(MODEL_DIR)/cgf_model_dpi.c
MODEL_DPI_BIN := $(MODEL_BUILD)/dpi_obj/cgf_model_dpi_tb

TEST_TARGETS += test-model
.PHONY: test-model threshold bound-check revert-table dead-4x4

# Reverting comparison as rules:iterations, rule ids as CGF_RVT_* in cgf_model.h (5 is the default)
MODEL_TABLE_BERS ?= 3.8e-3,3.9e-3,4.0e-3,4.2e-3
MODEL_TABLE_DECODERS ?= 5:7,0:7,0:10,2:7,3:7,4:7,6:7,7:7
MODEL_DEAD_SEED ?= 1
MODEL_DEAD_PATTERNS ?= 200
# Background BERs under the same patterns, each on the seeded block of the pattern's index
MODEL_DEAD_BERS ?= 1e-3 3.76e-3

# Case files of the top-level tests and their outcomes with reverting on and off
MODEL_CASE_DIR := dv/tests/cases
MODEL_CASES := $(MODEL_CASE_DIR)/top_dead_4x4.txt=flagged,flagged \
	$(MODEL_CASE_DIR)/top_dead_4x4_revert.txt=flagged,flagged \
	$(MODEL_CASE_DIR)/top_revert_4err.txt=corrected,flagged \
	$(MODEL_CASE_DIR)/top_dead_4x4_mixed.txt=flagged,wrong_codeword

# The model with its DPI layer as a library for the unit testbenches. Each unit build used to
# compile these sources again at its own optimization level, mostly -O0.
MODEL_DPI_LIB := $(MODEL_BUILD)/libcgf_model_dpi.a
MODEL_DPI_OBJS := $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/dpi_lib/%.o,$(MODEL_DPI_SRCS))
MODEL_SVDPI := -I$(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

$(MODEL_BUILD)/dpi_lib/%.o: $(MODEL_DIR)/%.c $(MODEL_HDRS) $(MODEL_DIR)/cgf_model_dpi.h
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) $(MODEL_SVDPI) -c -o $@ $<

$(MODEL_DPI_LIB): $(MODEL_DPI_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/libcgf_model.so: $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -shared -o $@ $(MODEL_SRCS) -lm

$(MODEL_BUILD)/cgf_model_test: $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/cgf_model_test.c
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SRCS) $(MODEL_DIR)/cgf_model_test.c -lm

$(MODEL_BUILD)/cgf_threshold: $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/cgf_threshold.c
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SRCS) $(MODEL_DIR)/cgf_threshold.c -lm -lpthread

$(MODEL_BUILD)/cgf_dead_patterns: $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/cgf_dead_patterns.c
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SRCS) $(MODEL_DIR)/cgf_dead_patterns.c -lm

$(MODEL_BUILD)/cgf_revert_case: $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/cgf_revert_case.c
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SRCS) $(MODEL_DIR)/cgf_revert_case.c -lm

# Verilator compiles the model sources as C++ together with the smoke testbench
$(MODEL_DPI_BIN): $(MODEL_DPI_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/cgf_model_dpi.h $(MODEL_DIR)/cgf_model_dpi.svh \
		$(MODEL_DIR)/cgf_model_dpi_tb.sv
	@mkdir -p $(MODEL_BUILD)
	$(VERILATOR) --binary -j 2 -Wall -Wno-DECLFILENAME -I$(MODEL_DIR) --top-module cgf_model_dpi_tb \
		--Mdir $(MODEL_BUILD)/dpi_obj -o cgf_model_dpi_tb -CFLAGS "-O2 -I$(CURDIR)/$(MODEL_DIR)" \
		$(MODEL_DIR)/cgf_model_dpi_tb.sv $(MODEL_DPI_SRCS) > $(MODEL_BUILD)/dpi_build.log 2>&1 \
		|| { tail -30 $(MODEL_BUILD)/dpi_build.log; exit 1; }

test-model: $(MODEL_BUILD)/cgf_model_test $(MODEL_BUILD)/libcgf_model.so $(MODEL_DPI_BIN) \
		$(MODEL_BUILD)/cgf_dead_patterns $(MODEL_BUILD)/cgf_revert_case
	$(MODEL_BUILD)/cgf_model_test
	$(MODEL_BUILD)/cgf_dead_patterns case $(MODEL_CASES)
	$(MODEL_BUILD)/cgf_dead_patterns show -s 1 -k 12 | cmp - $(MODEL_CASE_DIR)/top_dead_4x4_revert.txt
	$(MODEL_BUILD)/cgf_dead_patterns show -s 1 -k 97 -b 3.76e-3 | cmp - $(MODEL_CASE_DIR)/top_dead_4x4_mixed.txt
	$(MODEL_BUILD)/cgf_revert_case 1 4.0e-3 2 write | cmp - $(MODEL_CASE_DIR)/top_revert_4err.txt
	$(MODEL_DPI_BIN)
	$(PYTHON) $(MODEL_DIR)/check_galois.py $(MODEL_BUILD)/libcgf_model.so
	$(PYTHON) $(MODEL_DIR)/check_reedsolo.py $(MODEL_BUILD)/libcgf_model.so
	@echo "test-model: PASS"

THRESHOLD_ARGS = -s $(MODEL_SEED) -n $(MODEL_BLOCKS) -g $(MODEL_STEP) -l $(MODEL_LOW) -h $(MODEL_HIGH) -t $(MODEL_THREADS)

# Each run writes its log first, so a failing run fails the target
threshold: $(MODEL_BUILD)/cgf_threshold
	$(MODEL_BUILD)/cgf_threshold bisect $(THRESHOLD_ARGS) -r 1 -i 7 > $(MODEL_BUILD)/thr_rev7.log \
		|| { cat $(MODEL_BUILD)/thr_rev7.log; exit 1; }
	$(MODEL_BUILD)/cgf_threshold bisect $(THRESHOLD_ARGS) -r 0 -i 7 > $(MODEL_BUILD)/thr_plain7.log \
		|| { cat $(MODEL_BUILD)/thr_plain7.log; exit 1; }
	$(MODEL_BUILD)/cgf_threshold bisect $(THRESHOLD_ARGS) -r 0 -i 10 > $(MODEL_BUILD)/thr_plain10.log \
		|| { cat $(MODEL_BUILD)/thr_plain10.log; exit 1; }
	@cat $(MODEL_BUILD)/thr_rev7.log $(MODEL_BUILD)/thr_plain7.log $(MODEL_BUILD)/thr_plain10.log

bound-check: $(MODEL_BUILD)/cgf_threshold
	@test $(MODEL_THRESHOLD_GRID) -gt 0 || { echo "bound-check: FAIL (no threshold grid point set)"; exit 1; }
	$(MODEL_BUILD)/cgf_threshold scan $(THRESHOLD_ARGS) -r 1 -i 7 -p $$(($(MODEL_THRESHOLD_GRID) + 1)) -c 2 \
		> $(MODEL_BUILD)/bound_scan.log || { cat $(MODEL_BUILD)/bound_scan.log; exit 1; }
	@cat $(MODEL_BUILD)/bound_scan.log
	$(PYTHON) $(MODEL_DIR)/dead_pattern_bound.py --check $(MODEL_BUILD)/bound_scan.log

revert-table: $(MODEL_BUILD)/cgf_threshold
	$(MODEL_BUILD)/cgf_threshold table -s $(MODEL_SEED) -n $(MODEL_BLOCKS) -t $(MODEL_THREADS) \
		-b $(MODEL_TABLE_BERS) -d $(MODEL_TABLE_DECODERS) > $(MODEL_BUILD)/revert_table.log \
		|| { cat $(MODEL_BUILD)/revert_table.log; exit 1; }
	@cat $(MODEL_BUILD)/revert_table.log

# Every seeded 4x4 pattern must be flagged, alone and under background errors, and the
# dead-pattern rule must flag none of the seeded blocks at the threshold
dead-4x4: $(MODEL_BUILD)/cgf_dead_patterns $(MODEL_BUILD)/cgf_threshold
	$(MODEL_BUILD)/cgf_dead_patterns case $(MODEL_CASES)
	$(MODEL_BUILD)/cgf_dead_patterns count -s $(MODEL_DEAD_SEED) -n $(MODEL_DEAD_PATTERNS)
	@set -e; for b in $(MODEL_DEAD_BERS); do \
	  $(MODEL_BUILD)/cgf_dead_patterns mixed -s $(MODEL_DEAD_SEED) -n $(MODEL_DEAD_PATTERNS) -b $$b; \
	done
	$(MODEL_BUILD)/cgf_threshold point $(THRESHOLD_ARGS) -r 1 -i 7 -p $(MODEL_THRESHOLD_GRID) \
		> $(MODEL_BUILD)/dead_point.log || { cat $(MODEL_BUILD)/dead_point.log; exit 1; }
	@cat $(MODEL_BUILD)/dead_point.log
	@grep -q ' residual=0 uncorr=0 ' $(MODEL_BUILD)/dead_point.log \
		|| { echo "dead-4x4: FAIL (blocks flagged or wrong at the threshold)"; exit 1; }
