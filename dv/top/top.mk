# Terminal top testbench against the C reference model
TEST_TARGETS += test-top

TOP_DIR := dv/top
TOP_OUT := $(BUILD)/top
TOP_BIN := $(TOP_OUT)/obj/Vtb_cgf_term
TOP_DUT ?= -f rtl/cgf_term.f
TOP_CHECKERS ?= $(wildcard dv/checkers/cgf_*_chk.sv)
TOP_TB := $(TOP_DIR)/cgf_top_pkg.sv $(TOP_DIR)/tb_cgf_term.sv
TOP_C := $(addprefix dv/model/,cgf_gf.c cgf_code.c cgf_dec.c cgf_rs.c cgf_stream.c cgf_model_dpi.c) \
	$(TOP_DIR)/cgf_top_dpi.c
TOP_CASES := dv/tests/cases

# Threshold of the model's 2,000 seeded blocks (3.76e-3, the same with reverting on or off at seven
# iterations) and a point above it where some of the sampled blocks stay uncorrectable
TOP_BER_THRESHOLD ?= 3.76e-3
TOP_BER_ABOVE ?= 4.0e-3
TOP_BER_SEED ?= 1

# One plusarg set per test, each with its own seed
TOP_TESTS := clean-spread clean-short clean-long clean-random clean-random-b ber-threshold ber-above \
	dead-pattern checks-on-checks lof-mid-block reset-first-cycle jitter burst-underrun offset
TOP_ARGS_clean-spread := +seed=1 +placement=spread +expect_clean +expect_flagged=0
TOP_ARGS_clean-short := +seed=2 +placement=short +expect_clean +expect_flagged=0
TOP_ARGS_clean-long := +seed=3 +placement=long +expect_clean +expect_flagged=0
TOP_ARGS_clean-random := +seed=4 +placement=random +place_seed=11 +expect_clean +expect_flagged=0
TOP_ARGS_clean-random-b := +seed=13 +placement=random +place_seed=14 +expect_clean +expect_flagged=0
TOP_ARGS_ber-threshold := +seed=5 +placement=random +place_seed=12 +ber=$(TOP_BER_THRESHOLD) \
	+ber_seed=$(TOP_BER_SEED) +blocks=3 +expect_clean
TOP_ARGS_ber-above := +seed=6 +placement=spread +ber=$(TOP_BER_ABOVE) +ber_seed=$(TOP_BER_SEED) +blocks=3
TOP_ARGS_dead-pattern := +seed=7 +placement=short +case=$(TOP_CASES)/top_dead_4x4.txt +case_block=1 \
	+expect_flagged=1
TOP_ARGS_checks-on-checks := +seed=8 +placement=long +case=$(TOP_CASES)/top_checks_on_checks.txt \
	+case_block=1 +expect_clean +expect_flagged=0
TOP_ARGS_lof-mid-block := +seed=9 +placement=short +lof_block=2 +blocks=4
# rst_n at line word 5,580: block 2 arriving, block 1 in decode and block 0 in readout
TOP_ARGS_reset-first-cycle := +seed=10 +placement=short +reset_word=5580 +blocks=2 +expect_clean
TOP_ARGS_jitter := +seed=11 +placement=random +place_seed=13 +jitter=32 +ber=2.0e-3 +blocks=3
# A 64-bit burst inside block 1 (line bit 100,000 of the block) and one client slot in about 50 left empty
TOP_ARGS_burst-underrun := +seed=12 +placement=spread +burst_start=1144480 +burst_length=64 +client_drop=50
TOP_ARGS_offset := +seed=14 +placement=random +place_seed=15 +offset=137 +ber=2.0e-3 +blocks=2

.PHONY: test-top top-2000

$(TOP_BIN): $(TOP_TB) $(TOP_C) $(filter-out -f,$(TOP_DUT)) $(wildcard rtl/*/*.v rtl/*/*.vh rtl/include/*.vh rtl/cgf_term.f) $(TOP_CHECKERS)
	@mkdir -p $(TOP_OUT)/obj
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Irtl/include -Idv/model \
	  --top-module tb_cgf_term -Mdir $(TOP_OUT)/obj -o Vtb_cgf_term \
	  -CFLAGS "-O2 -I$(CURDIR)/dv/model" \
	  $(TOP_DUT) $(TOP_CHECKERS) $(TOP_TB) $(TOP_C) \
	  > $(TOP_OUT)/build.log 2>&1 || (tail -40 $(TOP_OUT)/build.log; exit 1)

# Every test runs from random initial state. A failing test fails the target after all have run.
top_seed = $(patsubst +seed=%,%,$(filter +seed=%,$(TOP_ARGS_$(1))))
top_run = { $(TOP_BIN) +test=$(1) $(TOP_ARGS_$(1)) +verilator+rand+reset+2 +verilator+seed+$(call top_seed,$(1)) \
	  > $(TOP_OUT)/$(1).log 2>&1 || echo $(1) >> $(TOP_OUT)/failed; \
	  grep -E '^(PASS|FAIL)|^  block|^$(1) ' $(TOP_OUT)/$(1).log | head -40; }

test-top: $(TOP_BIN)
	@rm -f $(TOP_OUT)/failed
	@$(foreach t,$(TOP_TESTS),$(call top_run,$(t));)
	@if [ -f $(TOP_OUT)/failed ]; then echo "test-top: FAIL ($$(tr '\n' ' ' < $(TOP_OUT)/failed))"; exit 1; fi
	@echo "test-top: PASS ($(words $(TOP_TESTS)) tests)"

# All 2,000 seeded blocks of the threshold run, outside CI
top-2000: $(TOP_BIN)
	$(TOP_BIN) +test=top-2000 +seed=2000 +placement=random +place_seed=21 +ber=$(TOP_BER_THRESHOLD) \
	  +ber_seed=$(TOP_BER_SEED) +ber_first=1 +pattern_base=0 +blocks=2000 +expect_clean \
	  +verilator+rand+reset+2 +verilator+seed+2000 | tee $(TOP_OUT)/top-2000.log
	@grep -q '^PASS' $(TOP_OUT)/top-2000.log
