# cgf_buf unit test and lint
BUF_BUILD := $(BUILD)/buf
BUF_RTL := $(shell cat rtl/buf/cgf_buf.f)
BUF_TB := dv/checkers/cgf_buf_chk.sv dv/unit/cgf_first_fail.sv dv/unit/buf/tb_buf.sv
# The runs take as long at -O1 as at -O2, and the builds take about half the CPU time
BUF_VFLAGS = --binary $(COV_VFLAGS) --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
	--x-assign unique --x-initial unique --top-module tb_buf -MAKEFLAGS OPT_FAST=-O1

# Seed, gearbox placement and scenario of each run
BUF_RUNS := 1:spread: 2:bunched: 3:random: 4:spread:+reset 5:bunched:+resync 8:spread:+jump 9:random:+noslot \
	10:spread:+pair=bypass 11:bunched:+pair=to-sfec 12:random:+pair=to-rs
BUF_SMALL_RUNS := 6:random:+resync 7:spread:+reset 13:spread:+pair=bypass

TEST_TARGETS += test-buf
COV_FILES += $(foreach r,$(BUF_RUNS),$(COV_DIR)/buf-$(firstword $(subst :, ,$(r))).dat) \
	$(foreach r,$(BUF_SMALL_RUNS),$(COV_DIR)/buf-small-$(firstword $(subst :, ,$(r))).dat)
LINT_TARGETS += lint-buf
.PHONY: test-buf test-buf-small test-buf-ring elab-buf-small lint-buf

$(BUF_BUILD)/tb_buf: $(BUF_RTL) $(BUF_TB) $(wildcard rtl/include/*.vh)
	@mkdir -p $(BUF_BUILD)
	$(VERILATOR) $(BUF_VFLAGS) -Mdir $(BUF_BUILD)/obj -o ../tb_buf $(BUF_TB) $(BUF_RTL)

$(BUF_BUILD)/small/tb_buf: $(BUF_RTL) $(BUF_TB) $(wildcard rtl/include/*.vh)
	@mkdir -p $(BUF_BUILD)/small
	$(VERILATOR) $(BUF_VFLAGS) +define+CGF_SMALL -Mdir $(BUF_BUILD)/small/obj -o ../tb_buf \
		$(BUF_TB) $(BUF_RTL)

# Runs of one build: binary, runs, target name
define buf_runs
	@set -e; for run in $(2); do \
		seed=$${run%%:*}; rest=$${run#*:}; gearbox=$${rest%%:*}; extra=$${rest#*:}; \
		log=$(dir $(1))run_$$seed.log; \
		echo "$(1) +seed=$$seed +gearbox=$$gearbox $$extra"; \
		if ! $(1) +seed=$$seed +gearbox=$$gearbox $$extra +blocks=6 \
			+verilator+seed+$$seed +verilator+rand+reset+2 $(UNIT_PLUSARGS) $(call cov_run,$(3:test-%=%)-$$seed) > $$log 2>&1; then \
			tail -n 30 $$log; echo "$(3): FAIL (seed $$seed)"; exit 1; fi; \
		grep '^tb_buf\|^cgf_buf_chk' $$log; \
		grep -q '^PASS tb_buf' $$log || { tail -n 30 $$log; echo "$(3): FAIL (seed $$seed)"; exit 1; }; \
		grep '^PASS' $$log; \
	done
endef

test-buf: test-buf-small test-buf-ring $(BUF_BUILD)/tb_buf
	$(call buf_runs,$(BUF_BUILD)/tb_buf,$(BUF_RUNS),test-buf)
	@echo "test-buf: PASS"

# Delay ring at the edge of the gearbox envelope with a frame slip, the reads aligned to a bank end
BUF_RING_TB := dv/checkers/cgf_buf_chk.sv dv/unit/buf/tb_buf_ring.sv
BUF_RING_VFLAGS = --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
	--x-assign unique --x-initial unique --top-module tb_buf_ring -MAKEFLAGS OPT_FAST=-O1

$(BUF_BUILD)/ring/tb_buf_ring: $(BUF_RTL) $(BUF_RING_TB) $(wildcard rtl/include/*.vh)
	@mkdir -p $(BUF_BUILD)/ring
	$(VERILATOR) $(BUF_RING_VFLAGS) -Mdir $(BUF_BUILD)/ring/obj -o ../tb_buf_ring $(BUF_RING_TB) $(BUF_RTL)

$(BUF_BUILD)/ring/slip.txt: dv/unit/buf/ring_slip.py rtl/include/cgf_ring.vh
	@mkdir -p $(BUF_BUILD)/ring
	$(PYTHON) dv/unit/buf/ring_slip.py rtl/include/cgf_ring.vh $@

test-buf-ring: $(BUF_BUILD)/ring/tb_buf_ring $(BUF_BUILD)/ring/slip.txt
	@log=$(BUF_BUILD)/ring/slip.log; \
	if ! $(BUF_BUILD)/ring/tb_buf_ring +stim=$(BUF_BUILD)/ring/slip.txt +verilator+seed+1 \
		+verilator+rand+reset+2 > $$log 2>&1; then tail -n 30 $$log; echo "test-buf-ring: FAIL"; exit 1; fi; \
	grep '^tb_buf_ring\|^cgf_buf_chk' $$log; \
	grep -q '^PASS tb_buf_ring' $$log || { tail -n 30 $$log; echo "test-buf-ring: FAIL"; exit 1; }
	@echo "test-buf-ring: PASS"

# Reduced build: same testbench, then a structural check of the elaborated netlist
test-buf-small: $(BUF_BUILD)/small/tb_buf elab-buf-small
	$(call buf_runs,$(BUF_BUILD)/small/tb_buf,$(BUF_SMALL_RUNS),test-buf-small)
	@echo "test-buf-small: PASS"

elab-buf-small:
	@mkdir -p $(BUF_BUILD)/small
	$(YOSYS) -q -l $(BUF_BUILD)/small/elab.log \
		-p 'read_slang -Irtl/include -D CGF_SMALL --top cgf_buf $(BUF_RTL); script syn/elab_check.ys'

# The reduced build compares against constants that its sizes make fixed (CMPCONST, UNSIGNED)
lint-buf:
	$(VERILATOR) --lint-only -Wall -Irtl/include --top-module cgf_buf $(BUF_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-CMPCONST -Wno-UNSIGNED -Irtl/include +define+CGF_SMALL \
		--top-module cgf_buf $(BUF_RTL)
	$(SLANG) -q -Irtl/include --top cgf_buf $(BUF_RTL)
	$(SLANG) -q -Irtl/include -D CGF_SMALL --top cgf_buf $(BUF_RTL)
	$(SLANG) -q -Irtl/include --top tb_buf $(BUF_RTL) $(BUF_TB)
	$(SLANG) -q -Irtl/include -D CGF_SMALL --top tb_buf $(BUF_RTL) $(BUF_TB)
	$(SLANG) -q -Irtl/include --top tb_buf_ring $(BUF_RTL) $(BUF_RING_TB)

# Generic Yosys cell counts, without ABC, of the parts of cgf_buf. The RAM wrappers are the ASAP7
# ones, so an array of 4,096 bits or less is counted in flops and the macros are black boxes.
# Each part is one submodule, and cgf_buf itself is run with its submodules as black boxes. The
# three bitmaps are one part counted once. It runs outside CI, one Yosys after the other.
BUF_AREA_OUT := $(BUF_BUILD)/area
BUF_AREA_MEM_KB ?= 6000000
BUF_AREA_FLOPS := -cell $$_DFF_P_ 01 -cell $$_DFF_PN0_ 01 -cell $$_DFF_PN1_ 01
BUF_AREA_MACROS := $(wildcard rtl/lib/asap7/models/fake*.v)
BUF_AREA_RTL := rtl/lib/asap7/cgf_ram_1p.v rtl/lib/asap7/cgf_ram_1r1w.v rtl/lib/asap7/cgf_asap7_sp.v \
	rtl/lib/asap7/cgf_asap7_rf.v $(wildcard rtl/lib/asap7/models/*.v) $(filter-out rtl/lib/%,$(BUF_RTL))
BUF_AREA_BLACK := $(foreach macro,$(BUF_AREA_MACROS),--blackboxed-module $(basename $(notdir $(macro))))
BUF_AREA_PARTS := cgf_buf_pace cgf_buf_delay cgf_buf_flips cgf_buf_bitmap cgf_buf_readout cgf_buf_rs \
	cgf_buf_par

# $(1) top, $(2) read options
define buf_area_run
	ulimit -v $(BUF_AREA_MEM_KB) && $(YOSYS) -q -l $(BUF_AREA_OUT)/$(1).log \
		-p 'read_slang -Irtl/include $(BUF_AREA_BLACK) $(2) $(BUF_AREA_RTL) --top $(1); \
		synth -flatten -noabc -noshare -top $(1); \
		dfflegalize $(BUF_AREA_FLOPS); opt_clean; tee -o $(BUF_AREA_OUT)/$(1).stat stat'

endef

.PHONY: area-buf

area-buf:
	@mkdir -p $(BUF_AREA_OUT)
	$(call buf_area_run,cgf_buf,$(foreach part,$(BUF_AREA_PARTS),--blackboxed-module $(part)))
	$(foreach part,$(BUF_AREA_PARTS),$(call buf_area_run,$(part),))
	@grep -H -E '^ +[0-9]+ cells$$' $(BUF_AREA_OUT)/*.stat
