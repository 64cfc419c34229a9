# Regenerator testbench against the model's regenerator path
TEST_TARGETS += test-regen

REGEN_DIR := dv/regen
REGEN_OUT := $(BUILD)/regen
REGEN_BIN := $(REGEN_OUT)/obj/Vtb_cgf_regen
REGEN_DUT ?= -f rtl/cgf_regen.f
REGEN_CHECKERS ?= $(wildcard dv/checkers/cgf_*_chk.sv)
REGEN_TB := dv/top/cgf_top_pkg.sv $(REGEN_DIR)/tb_cgf_regen.sv
REGEN_MODEL_C := $(addprefix dv/model/,cgf_gf.c cgf_code.c cgf_dec.c cgf_rs.c cgf_stream.c cgf_regen.c)
REGEN_C := $(REGEN_MODEL_C) dv/model/cgf_model_dpi.c dv/top/cgf_top_dpi.c dv/top/cgf_top_case.c \
	dv/top/cgf_top_pm.c dv/top/cgf_top_far.c $(REGEN_DIR)/cgf_regen_dpi.c
REGEN_SELFTEST := $(REGEN_OUT)/cgf_regen_test

# Threshold of the model's seeded blocks and the RS error rate of test-top's rs-ber
REGEN_BER ?= 3.76e-3
REGEN_RS_BER ?= 2.0e-3
REGEN_ERRORS := +ber=$(REGEN_BER) +rs_ber=$(REGEN_RS_BER) +ber_seed=1

# The receive side switches to RS only on an announcement, so a far end that asks for RS in block 0 is
# received in RS from block 33, one that asks in block 1 from block 34 and one that asks before its first
# word from block 32. A transmit commit made in block 0 switches the transmitter at block 33. Errors run
# over blocks 31 to 35, on both sides of the switch. A far end that runs RS from its first word (far_rs)
# announces RS with d = 63, so the receiver joins RS on the block after its first agreed vote.
REGEN_TESTS := conv-sf-sf conv-sf-rs conv-rs-sf mode-change lof-mid-block rst-alone preset-alone slip \
	offset-jitter jitter ais-follow conv-rs-rs rs-join rs-join-mf
REGEN_ARGS_conv-sf-sf := +seed=1 +placement=spread $(REGEN_ERRORS) +ber_first=1 +blocks=3
REGEN_ARGS_conv-sf-rs := +seed=2 +placement=short $(REGEN_ERRORS) +ber_first=31 +ber_last=35 +blocks=35 \
	+tx_commit=0,1,32 +far_commit=1,1 +expect_tx_rs=33 +expect_rx_rs=34
REGEN_ARGS_conv-rs-sf := +seed=3 +placement=long $(REGEN_ERRORS) +ber_first=2 +ber_last=4 +blocks=4 +far_rs \
	+expect_rx_rs=1
# fec_follow high: the received change reaches the transmitter on its own block, and a commit of a
# change back to super-FEC in block 0 is ignored
REGEN_ARGS_mode-change := +seed=5 +placement=spread $(REGEN_ERRORS) +ber_first=31 +ber_last=35 +blocks=35 \
	+follow +far_commit=0,1 +tx_commit=0,0,40 +expect_tx_rs=33 +expect_rx_rs=33
# Ten inverted FAS from frame 1 of block 2: out of frame at the fifth, loss of frame three frames later
# (CGF_LOF_FRAMES is 3 in this testbench), back in frame and multiframe in block 3
REGEN_ARGS_lof-mid-block := +seed=6 +placement=short $(REGEN_ERRORS) +ber_first=4 +blocks=4 +lof_block=2 \
	+lof_frames=10
# Each reset alone at receive line word 5,580, in block 2, with an access in the first cycle after it
REGEN_ARGS_rst-alone := +seed=7 +placement=long $(REGEN_ERRORS) +ber_first=1 +blocks=2 +reset_word=5580
REGEN_ARGS_preset-alone := +seed=8 +placement=random +place_seed=8 $(REGEN_ERRORS) +ber_first=1 +blocks=3 \
	+preset_word=5580

# The far end drops three frames at its line word 2,567, so the receive MFAS jumps by three, and 100 bits
# go into the line at receive word 8,460, so the frame moves to another bit position. Each gives a
# transmit slip.
REGEN_ARGS_slip := +seed=9 +placement=spread $(REGEN_ERRORS) +ber_first=6 +blocks=6 +drop=2567,3 \
	+bits=8460,100 +expect_slips=2
# A bit offset of 137 from the first word, so the frame is found one word after reset, and every gearbox
# word drawn over -32 to +32 cycles. The gaps are bunched so that the full range can be reached.
REGEN_ARGS_offset-jitter := +seed=10 +placement=long +jitter=32 +offset=137 $(REGEN_ERRORS) +ber_first=1 \
	+blocks=3 +expect_slips=1
# The same jitter on a frame that stays at bit offset 0, so no slip
REGEN_ARGS_jitter := +seed=14 +placement=long +jitter=32 $(REGEN_ERRORS) +ber_first=1 +blocks=3
# fec_follow high and an all-ones line for frames 8 to 39: every AIS frame leaves with byte 13 0xFF and
# no block on tx_line votes for RS
REGEN_ARGS_ais-follow := +seed=11 +placement=short $(REGEN_ERRORS) +follow +ones=8,39 +ber_first=6 \
	+blocks=6 +expect_ais
# RS in and out from block 33, the far end asking before its first word with three of the eight
# announcement bytes wrong in every block up to its switch
REGEN_ARGS_conv-rs-rs := +seed=12 +placement=random +place_seed=12 $(REGEN_ERRORS) +far_start=1 \
	+tx_commit=0,1,32 +ann_errors=0,32 +ber_first=32 +ber_last=34 +blocks=34 +expect_rx_rs=32 +expect_tx_rs=33
# fec_follow high and a far end that switches to RS at MFAS 0 of the next multiframe and runs on through
# our resets: rst_n alone in MFAS 249, then both resets in block 36. Each time the receiver joins RS on a
# d = 63 vote and the transmitter follows.
REGEN_ARGS_rs-join := +seed=13 +placement=spread +follow +far_start=1 +far_runs +reset_word=63545 \
	+both_word=73540 +blocks=4 +expect_join +expect_slips=1

# Both resets together at the far end's MFAS 0, its first RS block, so our framer restarts on the far end's
# frame and MFAS and no slip follows
REGEN_ARGS_rs-join-mf := +seed=15 +placement=spread +follow +far_start=1 +far_runs +both_word=65280 +blocks=4 \
	+expect_join

# A far end that runs RS from its first word and runs on through our resets, so the receiver joins RS on the
# vote of block 0 and block 1 is the first RS block. Errors at 2.0e-3 go on the far end's blocks 1 to 3.
# rst_n alone 30 words into block 1: the aligner is back in multiframe at its frame 3, and its frame rows
# 12 to 17 must leave with their line errors, not RS decoded.
REGEN_TESTS += reset-rs-first reset-rs-late lof-rs both-rs-first slip-rs preset-rs
REGEN_ARGS_reset-rs-first := +seed=16 +placement=spread $(REGEN_ERRORS) +far_rs +far_runs +reset_word=2070 \
	+ber_first=1 +ber_last=3 +blocks=2 +expect_slips=1 +expect_held
# rst_n alone in frame 6 of block 1, so the aligner is in frame at the start of block 2 but not yet in
# multiframe. The previous mode stays held through that block start, and the frame rows of block 2 found
# before its frame row 18 are not RS decoded either. fec_follow is high, so the transmitter takes the held
# receive mode after the reset.
REGEN_ARGS_reset-rs-late := +seed=17 +placement=short $(REGEN_ERRORS) +far_rs +far_runs +follow +reset_word=3600 \
	+ber_first=1 +ber_last=3 +blocks=2 +expect_slips=1 +expect_held
# Loss of frame in an RS block, as in lof-mid-block: the frame rows of block 2 that arrived whole in sync
# are RS decoded. The line errors of blocks 2 to 4 give two slips while the aligner regains the frame, in the
# design as in the model, so slips are allowed.
REGEN_ARGS_lof-rs := +seed=18 +placement=long $(REGEN_ERRORS) +far_rs +expect_rx_rs=1 +ber_first=2 +ber_last=4 \
	+blocks=4 +lof_block=2 +lof_frames=10 +expect_slips=0
# Both resets 30 words into block 1, the first RS block: the rest of that block is received in super-FEC, the
# receiver joins RS again on its first agreed vote, and the frame rows 0 to 17 of its first RS block must
# leave with their line errors
REGEN_ARGS_both-rs-first := +seed=19 +placement=random +place_seed=19 $(REGEN_ERRORS) +far_rs +far_runs \
	+both_word=2070 +ber_first=1 +ber_last=4 +blocks=3 +expect_slips=1 +expect_held
# The far end drops three frames in block 2 while the link runs RS, fec_follow low: a transmit slip with
# errors in the RS blocks on both sides of it
REGEN_ARGS_slip-rs := +seed=20 +placement=spread $(REGEN_ERRORS) +far_rs +expect_rx_rs=1 +ber_first=1 \
	+ber_last=5 +blocks=5 +drop=4590,3 +expect_slips=1
# As slip-rs with one frame dropped, so the MFAS count takes the received value one frame before the
# block start and the block in progress ends after seven frames
REGEN_TESTS += slip-rs-short slip-short slip-short-three
REGEN_ARGS_slip-rs-short := +seed=23 +placement=spread $(REGEN_ERRORS) +far_rs +expect_rx_rs=1 +ber_first=1 \
	+ber_last=5 +blocks=5 +drop=4590,1 +expect_slips=1
# The same short block in super-FEC, with errors at the threshold on block 1, whose decode runs while
# the short block 2 arrives
REGEN_ARGS_slip-short := +seed=24 +placement=spread $(REGEN_ERRORS) +ber_first=1 +ber_last=5 +blocks=5 \
	+drop=4590,1 +expect_slips=1
# Three frames dropped from frame 6 of block 2: the count jumps in frame 2 of block 3, which cuts block 2's
# column parity after its handoff B and leaves block 3 with five frames
REGEN_ARGS_slip-short-three := +seed=25 +placement=spread $(REGEN_ERRORS) +ber_first=1 +ber_last=5 +blocks=5 \
	+drop=5610,3 +expect_slips=1
# presetn alone in block 3 while the link runs RS, well after the switch of block 1 has reached tx_line:
# both active modes hold and the RS traffic is untouched
REGEN_ARGS_preset-rs := +seed=21 +placement=long $(REGEN_ERRORS) +far_rs +expect_rx_rs=1 +ber_first=1 +ber_last=3 \
	+blocks=3 +preset_word=6630

# A far end from MFAS 5 replaced at bit 30,000 of its frame 11 by one that starts at MFAS 137, as in
# test-top's far-restart tests, with errors at 1e-3 from block 1. The new frame is 30,100 bits later
# rather than 22,528, because the words of the old frames carry the new FAS on after correction, and
# the stream check, which frames tx_line by FAS alone, would take one at a word boundary for a frame
# start. The first new block starts about 4,630 line words after its slot was last given, so it gets
# none and is sent on as received.
REGEN_TESTS += far-restart
REGEN_ARGS_far-restart := +seed=26 +placement=spread +ber=1e-3 +ber_seed=1 +ber_first=1 +blocks=6 +far_mfas=5 \
	+far_restart=11,30000,137,30100 +expect_slips=1

# Two blocks in a row without a slot. The far end runs RS and is first seen at MFAS 7, so the acquisition
# block takes slot 0 at line word 0 and the block at MFAS 24 (line word 4,336) finds it busy. Its frames 25
# to 27 are lost, the count takes 32 at the fifth mismatch (line word 5,611), and that block start finds
# slot 0 busy again. Bypass is set 134 words after the first of these block starts and cleared 134 words
# after the second, so the first block must leave RS corrected and the second as received.
REGEN_TESTS += noslot-bypass noslot-mode
REGEN_ARGS_noslot-bypass := +seed=27 +placement=spread $(REGEN_ERRORS) +far_rs +offset=301 +drop=0,7,6375,3 \
	+bypass=4470,5745 +ber_first=1 +ber_last=3 +blocks=3 +expect_rx_rs=3 +expect_slips=1 +expect_noslot=24
# The same pair with a receive switch from RS to super-FEC between them. The far end runs RS from its first
# word and runs on through our reset, so the receiver joins RS from block 1 and keeps it through rst_n
# alone at receive word 2,295. The far end's words 2,294 to 67,063 never reach the line, so after the reset
# it is seen from MFAS 7 of its second multiframe, counting down to the change to super-FEC that it asked
# for in its block 3. The votes of the blocks at MFAS 8 and 16 (d = 3 and d = 2) switch the receiver at
# MFAS 32 with the far end.
REGEN_ARGS_noslot-mode := +seed=28 +placement=spread $(REGEN_ERRORS) +far_rs +far_runs +offset=301 \
	+reset_word=2295 +drop=2294,254,71655,3 +far_commit=3,0 +ber_first=33 +ber_last=36 +blocks=3 \
	+expect_slips=1 +expect_noslot=24

.PHONY: test-regen

$(REGEN_BIN): $(REGEN_TB) $(REGEN_C) dv/model/cgf_model.h $(filter-out -f,$(REGEN_DUT)) \
		$(wildcard rtl/*/*.v rtl/*/*.vh rtl/include/*.vh rtl/cgf_core.f) $(REGEN_CHECKERS) $(COV_CHECKERS)
	@mkdir -p $(REGEN_OUT)/obj
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Irtl/include -Idv/model \
	  $(TB_BUILD_VFLAGS) $(COV_VFLAGS) --top-module tb_cgf_regen -Mdir $(REGEN_OUT)/obj -o Vtb_cgf_regen \
	  -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/dv/top" -MAKEFLAGS OPT_FAST=-O2 \
	  $(REGEN_DUT) $(REGEN_CHECKERS) $(COV_CHECKERS) $(REGEN_TB) $(REGEN_C) \
	  > $(REGEN_OUT)/build.log 2>&1 || (tail -40 $(REGEN_OUT)/build.log; exit 1)

$(REGEN_SELFTEST): $(REGEN_MODEL_C) dv/model/cgf_model.h $(REGEN_DIR)/cgf_regen_test.c
	@mkdir -p $(REGEN_OUT)
	gcc -O2 -std=c99 -D_POSIX_C_SOURCE=200809L -Wall -Wextra -Idv/model -o $@ $(REGEN_MODEL_C) \
	  $(REGEN_DIR)/cgf_regen_test.c -lm

# Each test is its own target so make -j runs them side by side, all on one build. A failing test
# fails test-regen after all have run.
regen_seed = $(patsubst +seed=%,%,$(filter +seed=%,$(REGEN_ARGS_$(1))))
REGEN_RUNS := $(addprefix regen-run-,$(REGEN_TESTS))

regen-run-model: $(REGEN_SELFTEST)
	@rm -f $(REGEN_OUT)/model.failed
	@$(REGEN_SELFTEST) > $(REGEN_OUT)/model.log 2>&1 || touch $(REGEN_OUT)/model.failed
	@cat $(REGEN_OUT)/model.log

# A known failure can stop before it writes its coverage, so its file is not asked for
COV_FILES += $(patsubst %,$(COV_DIR)/regen-%.dat,$(filter-out $(REGEN_KNOWN_FAIL),$(REGEN_TESTS)))

regen-run-%: $(REGEN_BIN)
	@rm -f $(REGEN_OUT)/$*.failed
	@$(REGEN_BIN) +test=$* $(REGEN_ARGS_$*) +verilator+rand+reset+2 +verilator+seed+$(call regen_seed,$*) \
	  $(call cov_run,regen-$*) > $(REGEN_OUT)/$*.log 2>&1 || touch $(REGEN_OUT)/$*.failed
	@grep -E '^(PASS|FAIL)|^$* ' $(REGEN_OUT)/$*.log | head -40

# Tests listed in the README's known issues fail on the RTL today. They run with the others, and
# their result is printed but does not fail the target.
REGEN_KNOWN_FAIL :=

test-regen: regen-run-model $(REGEN_RUNS)
	@n=0; for t in model $(REGEN_TESTS); do \
	  known=0; case " $(REGEN_KNOWN_FAIL) " in *" $$t "*) known=1;; esac; \
	  if [ -f $(REGEN_OUT)/$$t.failed ]; then \
	    if [ $$known -eq 1 ]; then echo "test-regen: known failure $$t"; \
	    else echo "test-regen: FAIL $$t"; n=$$((n + 1)); fi; \
	  elif [ $$known -eq 1 ]; then echo "test-regen: known failure $$t now passes"; fi; \
	done; \
	if [ "$$n" -ne 0 ]; then echo "test-regen: FAIL ($$n of $(words model $(REGEN_TESTS)) tests)"; exit 1; fi
	@echo "test-regen: PASS ($(words model $(REGEN_TESTS)) tests, $(words $(REGEN_KNOWN_FAIL)) of them known failures)"
