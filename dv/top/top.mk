# Terminal top testbench against the C reference model
TEST_TARGETS += test-top

TOP_DIR := dv/top
TOP_OUT := $(BUILD)/top
TOP_BIN := $(TOP_OUT)/obj/Vtb_cgf_term
TOP_DUT ?= -f rtl/cgf_term.f
TOP_CHECKERS ?= $(wildcard dv/checkers/cgf_*_chk.sv)
TOP_TB := $(TOP_DIR)/cgf_top_pkg.sv $(TOP_DIR)/tb_cgf_term.sv
TOP_C := $(addprefix dv/model/,cgf_gf.c cgf_code.c cgf_dec.c cgf_rs.c cgf_stream.c cgf_regen.c cgf_model_dpi.c) \
	$(TOP_DIR)/cgf_top_dpi.c $(TOP_DIR)/cgf_top_case.c $(TOP_DIR)/cgf_top_pm.c $(TOP_DIR)/cgf_top_far.c
TOP_CASES := dv/tests/cases

# Threshold of the model's 2,000 seeded blocks (3.76e-3, the same with reverting on or off at seven
# iterations) and a point above it where some of the sampled blocks stay uncorrectable
TOP_BER_THRESHOLD ?= 3.76e-3
TOP_BER_ABOVE ?= 4.0e-3
TOP_BER_SEED ?= 1

# One plusarg set per test, each with its own seed
TOP_TESTS := clean-spread clean-short clean-long clean-random clean-random-b ber-threshold ber-above \
	dead-pattern checks-on-checks lof-mid-block reset-first-cycle jitter burst-underrun offset \
	four-error-row dead-pattern-revert revert-full-group revert-turnover revert-veto jitter-short jitter-long \
	jitter-wander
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

# Reverting cases. Each test first checks in the model that its case still shows the events it was built
# for, with the rule set the testbench compares against.
TOP_ARGS_four-error-row := +seed=20 +placement=random +place_seed=17 +case=$(TOP_CASES)/top_revert_4err.txt \
	+case_block=1 +expect_clean +expect_flagged=0 +expect_undo +expect_differs
TOP_ARGS_dead-pattern-revert := +seed=21 +placement=short +case=$(TOP_CASES)/top_dead_4x4_revert.txt \
	+case_block=1 +expect_flagged=1 +expect_last_veto +expect_differs
TOP_ARGS_revert-full-group := +seed=15 +placement=spread +case=$(TOP_CASES)/top_revert_full_group.txt \
	+case_block=1 +expect_flagged=1 +expect_full_group
TOP_ARGS_revert-turnover := +seed=16 +placement=random +place_seed=16 \
	+case=$(TOP_CASES)/top_revert_turnover.txt +case_block=1 +expect_flagged=1 +expect_turnover
TOP_ARGS_revert-veto := +seed=17 +placement=long +case=$(TOP_CASES)/top_revert_veto.txt +case_block=2 \
	+blocks=3 +expect_flagged=1 +expect_last_veto +expect_differs

# Both gearboxes swept between -J and +J (J = 32) at the two bunched placements and a random one
TOP_ARGS_jitter-short := +seed=18 +placement=short +jitter=32 +jitter_wander +ber=2.0e-3 +blocks=2
TOP_ARGS_jitter-long := +seed=19 +placement=long +jitter=32 +jitter_wander +ber=2.0e-3 +blocks=2
TOP_ARGS_jitter-wander := +seed=22 +placement=random +place_seed=18 +jitter=32 +jitter_wander +ber=2.0e-3 \
	+blocks=3

# FEC mode changes. A commit (block, mode, lead) is made at info slot 600 of its block, so a lead of 32
# blocks requested in block 0 switches at block 33. Errors run only up to a block before the last one, so
# the RS counters can be compared with the model once the run ends. ann_last (value, frames) overwrites
# byte 13 of the first frames of each block that announces d = 1: a 4 to 4 split, d = 0 and reserved mode 2
# must all leave the earlier schedule in place.
TOP_RS_BER ?= 2.0e-3
TOP_TESTS += rs-ber mode-sf-rs mode-rs-sf lead-62 commit-ignored
# rs-ber takes rx_line from a far end that runs RS from its first word, so the receiver joins RS on the
# d = 63 vote of block 0 and our transmitter stays in super-FEC. Its error patterns are those that the
# run with a commit put on blocks 33 to 36.
TOP_ARGS_rs-ber := +seed=31 +placement=random +place_seed=31 +far_rs +ber=$(TOP_RS_BER) \
	+ber_seed=31 +ber_first=2 +ber_last=5 +blocks=7 +bypass_first=4 +bypass_last=4 \
	+expect_rs_8_9 +expect_switches=1
TOP_ARGS_mode-sf-rs := +seed=32 +placement=spread +commit_a=0,1,32 +ber=$(TOP_RS_BER) +ber_seed=32 \
	+ber_first=30 +ber_last=35 +blocks=36 +bypass_first=31 +bypass_last=31 +ann_errors=3 +ann_last=69,4 \
	+expect_switches=1
TOP_ARGS_mode-rs-sf := +seed=33 +placement=short +commit_a=0,1,32 +commit_b=33,0,32 +ber=$(TOP_RS_BER) \
	+ber_seed=33 +ber_first=63 +ber_last=68 +blocks=70 +ann_errors=3 +ann_last=0,8 +expect_switches=2
TOP_ARGS_lead-62 := +seed=34 +placement=long +commit_a=0,1,62 +ber=$(TOP_RS_BER) +ber_seed=34 +ber_first=61 \
	+ber_last=64 +blocks=65 +ann_errors=3 +ann_last=129,8 +expect_switches=1
# Leads of 20 and 63 are ignored, 32 is taken at block 3, and a commit while it is pending is ignored
TOP_ARGS_commit-ignored := +seed=35 +placement=random +place_seed=35 +commit_a=0,1,20 +commit_b=1,1,63 \
	+commit_c=2,1,32 +commit_d=4,0,40 +blocks=5 +expect_refused=3 +expect_switches=0

# Corrected-bit counters at the threshold BER with the injector on top of the channel errors: random
# hits on about one line word in 64, and a 16-bit mask on line word 59 of MFAS 17, which holds info
# lanes of block 2 and column parity of block 1. Every block's counts are compared as it finishes.
TOP_TESTS += pm-random pm-mask
TOP_ARGS_pm-random := +seed=41 +placement=random +place_seed=41 +ber=$(TOP_BER_THRESHOLD) \
	+ber_seed=$(TOP_BER_SEED) +blocks=3 +expect_clean +pm_check +inj_rand_thr=0400 +pm_tick_period=5000
TOP_ARGS_pm-mask := +seed=42 +placement=spread +ber=$(TOP_BER_THRESHOLD) +ber_seed=$(TOP_BER_SEED) \
	+blocks=3 +expect_clean +pm_check +inj_mask_bits=16 +inj_mask_mfas=17 +inj_mask_word=59 \
	+pm_tick_period=7000

# The same in RS mode, switched at block 33, at the RS test BER on blocks 33 to 36. Every RS frame row
# event of the monitor is compared with the model's decode of its frame row and with the errors injected
# on its codewords. The random test lowers SF to 1.5e-3 so that both SD and SF are declared in the
# errored blocks and cleared in the clean ones after them.
TOP_TESTS += pm-rs-random pm-rs-mask
TOP_ARGS_pm-rs-random := +seed=45 +placement=random +place_seed=45 +commit_a=0,1,32 +ber=$(TOP_RS_BER) \
	+ber_seed=45 +ber_first=33 +ber_last=36 +blocks=39 +expect_switches=1 +pm_check +pm_rs_check \
	+inj_rand_thr=0400 +pm_tick_period=1500 +sf_thr=00624DD3 +expect_sd_sf
TOP_ARGS_pm-rs-mask := +seed=44 +placement=spread +commit_a=0,1,32 +ber=$(TOP_RS_BER) +ber_seed=44 \
	+ber_first=33 +ber_last=36 +blocks=37 +expect_switches=1 +pm_check +pm_rs_check +inj_mask_bits=32 \
	+inj_mask_mfas=17 +inj_mask_word=59 +pm_tick_period=2000

# Interrupt sources. A dead pattern makes block 1 uncorrectable, so INT_STATUS.UNCORR must be set when
# it is read in block 8 (counted on the transmit side, so about two blocks later at the monitor), and
# every bit is then cleared. The RS blocks from block 33 hold uncorrectable
# codewords, so RS_UNCORR must be set at the end and UNCORR must still be clear.
TOP_TESTS += uncorr-rs
TOP_ARGS_uncorr-rs := +seed=62 +placement=short +case=$(TOP_CASES)/top_dead_4x4.txt +case_block=1 \
	+int_read_block=8 +commit_a=0,1,32 +ber=$(TOP_RS_BER) +ber_seed=62 +ber_first=33 +ber_last=34 +blocks=35 \
	+expect_switches=1 +expect_int_mid=8 +expect_int_end=800 +expect_int_clear=8

# An RS codeword with nine byte errors at distance eight from another codeword in block 34, which the
# decoder miscorrects. Words, RS records and every counter must equal the model's.
TOP_TESTS += rs-miscorrect
TOP_ARGS_rs-miscorrect := +seed=46 +placement=spread +commit_a=0,1,32 +blocks=35 +expect_switches=1 \
	+line_case=$(TOP_CASES)/top_rs_miscorrect.txt +line_case_block=34 +expect_miscorrect=1 +pm_check \
	+pm_rs_check +pm_tick_period=2000

# Every block's receive span stretched by 2J (word 0 at -J, the last input word at +J), so the latency
# must be exactly 2J below that of the placement
TOP_TESTS += jitter-stretch
TOP_ARGS_jitter-stretch := +seed=23 +placement=long +jitter=32 +jitter_stretch +ber=2.0e-3 +blocks=3

# rst_n alone 300 receive words into block 33, the first RS block at the receiver, when both sides have
# switched. The active modes and the previous block's mode (super-FEC) hold, so the words of frame rows 0
# to 17 of the first block after the reset must be flagged.
TOP_TESTS += reset-rs-prev
TOP_ARGS_reset-rs-prev := +seed=57 +placement=spread +commit_a=0,1,32 +reset_word=67620 +reset_rx +blocks=3 \
	+expect_switches=1

# A far-end restart: 100 idle words on the receive line after frame 3 of block 2, at the bunched placement
# with the shortest span. Blocks 2 and 3 are lost while the receiver re-frames, and from block 4 on every
# word must again leave CGF_D_RX after its line word, with the block latency of the new phase (1,331
# cycles, the longest span, against 1,450 before).
TOP_TESTS += restart
TOP_ARGS_restart := +seed=24 +placement=short +restart_block=2 +restart_words=100 +ber=2.0e-3 +blocks=5

# Power-up from random flop state. The datapath reset is asserted three edges after rst_n falls, so the
# checkers see random state until then. Seed 43 once made the encoder checker fire at the first edge.
# A 4x4 dead pattern on a block with errors at the threshold BER, which only the dead-pattern flag marks
TOP_TESTS += dead-pattern-mixed
TOP_ARGS_dead-pattern-mixed := +seed=25 +placement=spread +case=$(TOP_CASES)/top_dead_4x4_mixed.txt \
	+case_block=1 +expect_flagged=1

TOP_TESTS += power-up-43
TOP_ARGS_power-up-43 := +seed=43 +placement=random +place_seed=43 +blocks=2 +expect_clean

# Readout ahead of the decode. The receive line stays idle for whole gearbox periods from frame 6 of
# a block, which stretches its span past the decode budget, so the readout cuts its decode. The
# paused block is clean, so its words must be the received words, all flagged, with the block latency
# shortened by exactly the pause. In decode-cut four periods in block 2 cut the decode in row pass 1,
# and block 3 carries errors and must decode as in the model. In decode-cut-late one period in
# block 1 cuts it in a later half-pass.
TOP_TESTS += decode-cut decode-cut-late
TOP_ARGS_decode-cut := +seed=26 +placement=spread +pause_a=2,4 +ber=2.0e-3 +ber_first=3 +ber_last=3 \
	+blocks=3 +expect_flagged=1
TOP_ARGS_decode-cut-late := +seed=27 +placement=spread +pause_a=1,1 +blocks=2 +expect_flagged=1

# Register file at the top. presetn alone at line word 5,580 (traffic must go on untouched), both
# resets there, the two loopbacks from the start at the full gearbox rate, and the active mode kept
# by rst_n alone in RS mode with a change announced, then cleared by both resets. mode-preset has
# presetn alone at block 16, in the announcement of the change to RS, and again at block 34 in RS mode.
TOP_TESTS += preset-alone both-resets line-loop client-loop mode-reset mode-preset
TOP_ARGS_preset-alone := +seed=51 +placement=short +preset_word=5580 +blocks=3 +expect_clean
TOP_ARGS_both-resets := +seed=52 +placement=short +reset_word=5580 +both_resets +blocks=2 +expect_clean
TOP_ARGS_line-loop := +seed=53 +placement=short +line_loop +blocks=3 +expect_clean +expect_flagged=0
TOP_ARGS_client-loop := +seed=54 +placement=random +place_seed=54 +client_loop +blocks=3 +expect_clean \
	+expect_flagged=0
TOP_ARGS_mode-reset := +seed=55 +placement=spread +commit_a=0,1,32 +commit_b=33,0,32 +reset_word=71400 \
	+mode_reset +blocks=37
TOP_ARGS_mode-preset := +seed=56 +placement=random +place_seed=56 +commit_a=0,1,32 +preset_word=32640 \
	+preset_word_b=69360 +blocks=36 +expect_switches=1

# Client loopback set once the datapath runs, while the client holds a frame-start word on s_axis that
# it offered before the first request. Requests start only after the write, the held word must never
# reach a slot, and the loop must then run as in client-loop.
TOP_TESTS += client-loop-switch
TOP_ARGS_client-loop-switch := +seed=60 +placement=spread +client_loop +loop_switch +blocks=3 +expect_clean \
	+expect_flagged=0

# The far end drops three frames at the start of frame 2 of block 2 (its line word 4,590), so the receive
# MFAS jumps by three while the frame stays in place. Every word and flag is checked against the
# regenerator model's receive side, which has its own aligner. slip-rs runs on a far end in RS from its
# first word with errors at 2.0e-3 on both sides of the jump, and the frame rows that arrive whole in frame
# and in multiframe must be RS decoded. slip-sfec is the same jump in super-FEC at the threshold BER.
TOP_TESTS += slip-rs slip-sfec
TOP_ARGS_slip-rs := +seed=58 +placement=spread +far_rs +drop=4590,3 +ber=$(TOP_RS_BER) +ber_seed=58 +ber_first=1 \
	+ber_last=4 +blocks=4 +expect_switches=1 +expect_fixed_near
TOP_ARGS_slip-sfec := +seed=59 +placement=short +drop=4590,3 +ber=$(TOP_BER_THRESHOLD) +ber_seed=$(TOP_BER_SEED) \
	+ber_first=1 +ber_last=4 +blocks=4

# The first frames after reset against the G.709 scrambler built in the testbench from its generating
# polynomial, with a request in every cycle and an all-zero client
TOP_TESTS += scr-g709
TOP_ARGS_scr-g709 := +seed=60 +scr_g709
# rx_line from a far end of the model in super-FEC on a clean line, so the descrambler must be the
# model's, which is checked against G.709 in test-model
TOP_TESTS += far-sfec
TOP_ARGS_far-sfec := +seed=61 +placement=random +place_seed=61 +far_sfec +blocks=3 +expect_clean +expect_flagged=0

# Line mode: a far end from MFAS 5 (its first whole block at MFAS 8) feeds rx_line from the first word the
# datapath takes, and every m_axis word, flag and time is checked against the regenerator model's receive
# side on the same words, with every decoded block's corrected ones and zeros at the monitor. The
# restart tests replace the far end at bit 30,000 of its frame 11 by one that starts at MFAS 137 with
# its frame 22,528 bits later. Odd seeds run at 1e-3 and even ones at 3e-3 from frame 3. When the new
# frame is found at once, its first block (MFAS 144) starts about 4,630 line words after the slot it
# asks for was last given and gets none, as in seeds 1 and 4. A FAS error on the new frame delays the
# sync. The count can then pass MFAS 24 in presync, which takes the refusal instead, or it syncs in
# mid-block, as in seed 14, and the new far end's frame rows 12 to 17 go to the received parity store
# of the block of MFAS 8 before that block's count has read it.
TOP_FAR_ARGS := +placement=spread +far_mfas=5 +line_ber_frame=3
TOP_RESTART_ARGS := $(TOP_FAR_ARGS) +far_restart_a=11,30000,137,22528 +line_frames=50 +expect_decoded_min=3
TOP_RESTART_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16
$(foreach s,$(TOP_RESTART_SEEDS),$(eval TOP_ARGS_far-restart-$(s) := +seed=$(s) $(TOP_RESTART_ARGS) \
	+line_ber=$(if $(filter 1 3 5 7 9 11 13 15,$(s)),1e-3,3e-3)))
TOP_ARGS_far-restart-1 += +expect_refused_min=1
TOP_ARGS_far-restart-4 += +expect_refused_min=1
# Four restarts, at frames 11, 27, 43 and 59 of the far end before each, at 2e-3
TOP_FOUR_ARGS := $(TOP_FAR_ARGS) +far_restart_a=11,30000,137,22528 +far_restart_b=27,30000,201,30100 \
	+far_restart_c=43,30000,66,12345 +far_restart_d=59,30000,9,40960 +line_ber=2e-3 +line_frames=90 \
	+expect_refused_min=2 +expect_decoded_min=2
TOP_FOUR_SEEDS := 1 2 3 4 5 6 7 8
$(foreach s,$(TOP_FOUR_SEEDS),$(eval TOP_ARGS_four-restarts-$(s) := +seed=$(s) $(TOP_FOUR_ARGS)))
# The far end loses its frames 15 to 17 (MFAS 20 to 22) at 1.5e-3 with clean FAS, at a bit offset drawn
# once per seed, so the count takes the received MFAS 27 where frame 22 arrives. A pm_tick 1,161 cycles
# after word 1911 of the block of MFAS 8 closes the interval of that block's result, and PM_ONES,
# PM_ZEROS, PM_BLOCKS and PM_UNCORR must then hold its counts in the model.
TOP_JUMP_ARGS := $(TOP_FAR_ARGS) +far_drop=15,3 +line_ber=1.5e-3 +clean_fas +tick_after_first=1161 \
	+expect_first_mfas=8 +line_frames=36 +expect_decoded_min=2
TOP_ARGS_jump-pm-2 := +seed=2 +offset=333 $(TOP_JUMP_ARGS)
TOP_ARGS_jump-pm-3 := +seed=3 +offset=470 $(TOP_JUMP_ARGS)
TOP_ARGS_jump-pm-4 := +seed=4 +offset=95 $(TOP_JUMP_ARGS)
TOP_TESTS += far-restart-1 far-restart-4 far-restart-14 four-restarts-1 jump-pm-2 jump-pm-3 jump-pm-4
# Two block starts in a row without a slot. A far end in RS from its frame of MFAS 7 (errors at 2e-3 from
# frame 3, clean FAS) loses its frames of MFAS 25 to 27. The receiver joins RS at MFAS 16, the block of
# MFAS 24 starts at line word 4,336, within 6,000 words of the grant of slot 0 at line word 0, and the
# count takes 32 at the fifth mismatch 1,275 words later, so both blocks are refused. In noslot-bypass
# FEC_CTRL.BYPASS is set 200 cycles after the block start of MFAS 24 and cleared 200 cycles after the one
# of MFAS 32, so only the second block is in bypass. In noslot-mode the far end asks at its block 4 for
# super-FEC with a lead of 32, and 256 of its frames from MFAS 17 on are dropped, which the receiver cannot
# see, so the block of MFAS 32 is its first super-FEC block. The block of MFAS 24 must leave RS corrected.
TOP_NOSLOT_ARGS := +placement=spread +far_mfas=7 +far_fec=1 +line_ber=2e-3 +line_ber_frame=3 +clean_fas \
	+line_frames=31 +expect_refused_min=2
TOP_ARGS_noslot-bypass := +seed=71 +offset=229 $(TOP_NOSLOT_ARGS) +far_drop=18,3 +bypass_mfas=24,32 +bypass_after=200 \
	+noslot_pair=24,1,1
TOP_ARGS_noslot-mode := +seed=72 +offset=401 $(TOP_NOSLOT_ARGS) +far_request=4,0,32 +far_drop=10,256 \
	+far_drop_b=18,3 +noslot_pair=24,0,0
TOP_TESTS += noslot-bypass noslot-mode

.PHONY: test-top top-2000 top-2000-above top-cases test-top-lof top-lof-full top-far-restart top-four-restarts

# The testbench build shortens loss of frame to TOP_LOF_FRAMES frames (see test-top-lof). Only the hot
# code is compiled at -O2, because raising the start-up code too costs build time and saves nothing.
TOP_LOF_FRAMES := 24

# Build cost of the two top testbenches. Verilator unrolls every loop of up to 64 passes by default,
# which more than doubles the C++ of the core, so we keep loops of more than eight passes rolled. The
# runs then take 8 to 15% more CPU time, far less than the build saves. GCC then spends half of its time on value numbering alias queries in the long flat
# functions, and capping those halves the compile of the largest files.
TB_BUILD_VFLAGS := --unroll-count 8 -CFLAGS --param=sccvn-max-alias-queries-per-access=50
TOP_SRCS := $(TOP_TB) $(TOP_C) $(TOP_DIR)/cgf_top_case.h $(filter-out -f,$(TOP_DUT)) \
	$(wildcard rtl/*/*.v rtl/*/*.vh rtl/include/*.vh rtl/cgf_term.f rtl/cgf_core.f) $(TOP_CHECKERS) $(COV_CHECKERS)
TOP_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Irtl/include -Idv/model --top-module tb_cgf_term \
	-o Vtb_cgf_term -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/$(TOP_DIR)"

$(TOP_BIN): $(TOP_SRCS)
	@mkdir -p $(TOP_OUT)/obj
	$(VERILATOR) $(TOP_VFLAGS) $(TB_BUILD_VFLAGS) $(COV_VFLAGS) -MAKEFLAGS OPT_FAST=-O2 +define+CGF_TB_LOF_FRAMES=$(TOP_LOF_FRAMES) \
	  -Mdir $(TOP_OUT)/obj $(TOP_DUT) $(TOP_CHECKERS) $(COV_CHECKERS) $(TOP_TB) $(TOP_C) \
	  > $(TOP_OUT)/build.log 2>&1 || (tail -40 $(TOP_OUT)/build.log; exit 1)

# Every test runs from random initial state, each as its own target so that make -j runs them side by
# side (the top-run-<test> targets are never files, so they always run). A failing test fails test-top
# after all have run.
top_seed = $(patsubst +seed=%,%,$(filter +seed=%,$(TOP_ARGS_$(1))))
TOP_RUNS := $(addprefix top-run-,$(TOP_TESTS))

# A known failure can stop before it writes its coverage, so its file is not asked for
COV_FILES += $(patsubst %,$(COV_DIR)/top-%.dat,$(filter-out $(TOP_KNOWN_FAIL),$(TOP_TESTS))) \
	$(COV_DIR)/top-lof.dat

top-run-%: $(TOP_BIN)
	@rm -f $(TOP_OUT)/$*.failed
	@$(TOP_BIN) +test=$* $(TOP_ARGS_$*) +verilator+rand+reset+2 +verilator+seed+$(call top_seed,$*) \
	  $(call cov_run,top-$*) > $(TOP_OUT)/$*.log 2>&1 || touch $(TOP_OUT)/$*.failed
	@grep -E '^(PASS|FAIL)|^  block|^$* ' $(TOP_OUT)/$*.log | head -40

# Tests listed in the README's known issues fail on the RTL today. They run with the others, and
# their result is printed but does not fail the target.
TOP_KNOWN_FAIL :=

test-top: $(TOP_RUNS)
	@n=0; for t in $(TOP_TESTS); do \
	  known=0; case " $(TOP_KNOWN_FAIL) " in *" $$t "*) known=1;; esac; \
	  if [ -f $(TOP_OUT)/$$t.failed ]; then \
	    if [ $$known -eq 1 ]; then echo "test-top: known failure $$t"; \
	    else echo "test-top: FAIL $$t"; n=$$((n + 1)); fi; \
	  elif [ $$known -eq 1 ]; then echo "test-top: known failure $$t now passes"; fi; \
	done; \
	if [ "$$n" -ne 0 ]; then echo "test-top: FAIL ($$n of $(words $(TOP_TESTS)) tests)"; exit 1; fi
	@echo "test-top: PASS ($(words $(TOP_TESTS)) tests, $(words $(TOP_KNOWN_FAIL)) of them known failures)"

# Every variant of the far-end restarts, outside CI
top_list_result = n=0; for t in $(2); do \
	  if [ -f $(TOP_OUT)/$$t.failed ]; then echo "$(1): FAIL $$t"; n=$$((n + 1)); fi; done; \
	  if [ "$$n" -ne 0 ]; then echo "$(1): FAIL ($$n of $(words $(2)) tests)"; exit 1; fi; \
	  echo "$(1): PASS ($(words $(2)) tests)"
TOP_RESTART_ALL := $(addprefix far-restart-,$(TOP_RESTART_SEEDS))
TOP_FOUR_ALL := $(addprefix four-restarts-,$(TOP_FOUR_SEEDS))

top-far-restart: $(addprefix top-run-,$(TOP_RESTART_ALL))
	@$(call top_list_result,$@,$(TOP_RESTART_ALL))

top-four-restarts: $(addprefix top-run-,$(TOP_FOUR_ALL))
	@$(call top_list_result,$@,$(TOP_FOUR_ALL))

# All 2,000 seeded blocks of the threshold run, outside CI. TOP_LONG_BASE and TOP_LONG_BLOCKS run a part
# of them (blocks base+1 to base+count of the seeded patterns), so the 2,000 can be split across runs.
TOP_LONG_BASE ?= 0
TOP_LONG_BLOCKS ?= 2000
TOP_LONG_ARGS = +placement=random +ber_seed=$(TOP_BER_SEED) +ber_first=1 +pattern_base=$(TOP_LONG_BASE) \
	+blocks=$(TOP_LONG_BLOCKS) +verilator+rand+reset+2
TOP_LONG_LOG = $(TOP_OUT)/$(1)-$(TOP_LONG_BASE)-$(TOP_LONG_BLOCKS).log

top-2000: $(TOP_BIN)
	$(TOP_BIN) +test=top-2000 +seed=2000 +place_seed=21 +ber=$(TOP_BER_THRESHOLD) $(TOP_LONG_ARGS) +expect_clean \
	  +verilator+seed+2000 | tee $(call TOP_LONG_LOG,top-2000)
	@grep -q '^PASS' $(call TOP_LONG_LOG,top-2000)

# The same blocks above the threshold, outside CI. Some blocks keep residual errors or are flagged
# there, and every word, flag, flip count and residual must equal the model's.
TOP_BER_2000_ABOVE ?= 3.9e-3
top-2000-above: $(TOP_BIN)
	$(TOP_BIN) +test=top-2000-above +seed=2001 +place_seed=22 +ber=$(TOP_BER_2000_ABOVE) $(TOP_LONG_ARGS) \
	  +print_limit=20 +verilator+seed+2001 | tee $(call TOP_LONG_LOG,top-2000-above)
	@grep -q '^PASS' $(call TOP_LONG_LOG,top-2000-above)

# Loss of frame from frame 1 of block 2 until LOF is declared and its interrupt checked. The default
# count of 2568 frames takes about two million cycles, so CI runs the test on the testbench build with
# its count of TOP_LOF_FRAMES, and top-lof-full runs it outside CI on a build that keeps the top's own
# default, compiled at -O1 because its run is short next to its compile.
TEST_TARGETS += test-top-lof
TOP_FULL_OUT := $(BUILD)/top-full
TOP_FULL_BIN := $(TOP_FULL_OUT)/obj/Vtb_cgf_term
TOP_ARGS_lof := +seed=36 +placement=short +lof_block=2 +lof_test +blocks=10
TOP_ARGS_lof-full := +seed=37 +placement=random +place_seed=37 +lof_block=2 +lof_test +blocks=648

$(TOP_FULL_BIN): $(TOP_SRCS)
	@mkdir -p $(TOP_FULL_OUT)/obj
	$(VERILATOR) $(TOP_VFLAGS) $(TB_BUILD_VFLAGS) -MAKEFLAGS OPT_FAST=-O1 -Mdir $(TOP_FULL_OUT)/obj \
	  $(TOP_DUT) $(TOP_CHECKERS) $(TOP_TB) $(TOP_C) \
	  > $(TOP_FULL_OUT)/build.log 2>&1 || (tail -40 $(TOP_FULL_OUT)/build.log; exit 1)

test-top-lof: $(TOP_BIN)
	@$(TOP_BIN) +test=lof $(TOP_ARGS_lof) +verilator+rand+reset+2 +verilator+seed+36 \
	  $(call cov_run,top-lof) > $(TOP_OUT)/lof.log 2>&1; rc=$$?; grep -E '^(PASS|FAIL)|^lof ' $(TOP_OUT)/lof.log | head -40; \
	  grep -q '^PASS' $(TOP_OUT)/lof.log && [ $$rc -eq 0 ]

top-lof-full: $(TOP_FULL_BIN)
	$(TOP_FULL_BIN) +test=lof-full $(TOP_ARGS_lof-full) +verilator+rand+reset+2 +verilator+seed+37 \
	  | tee $(TOP_FULL_OUT)/lof-full.log
	@grep -q '^PASS' $(TOP_FULL_OUT)/lof-full.log

# Rebuilds the reverting case files in dv/tests/cases and prints their events in the model
TOP_CASE_SRCS := $(addprefix dv/model/,cgf_gf.c cgf_code.c cgf_dec.c cgf_rs.c cgf_stream.c) \
	$(TOP_DIR)/cgf_top_case.c $(TOP_DIR)/cgf_top_build_cases.c
TOP_CASE_BIN := $(TOP_OUT)/cgf_top_build_cases

$(TOP_CASE_BIN): $(TOP_CASE_SRCS) $(TOP_DIR)/cgf_top_case.h dv/model/cgf_model.h
	@mkdir -p $(TOP_OUT)
	gcc -O2 -std=c99 -Wall -Wextra -Idv/model -I$(TOP_DIR) -o $@ $(TOP_CASE_SRCS) -lm

top-cases: $(TOP_CASE_BIN)
	$(TOP_CASE_BIN) $(TOP_CASES)
