# cgf_buf unit test and lint
BUF_BUILD := $(BUILD)/buf
BUF_RTL := $(shell cat rtl/buf/cgf_buf.f)
BUF_TB := dv/checkers/cgf_buf_chk.sv dv/unit/buf/tb_buf.sv
BUF_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
	--x-assign unique --x-initial unique --top-module tb_buf -CFLAGS -O2

# Seed, gearbox placement and scenario of each run
BUF_RUNS := 1:spread: 2:bunched: 3:random: 4:spread:+reset 5:bunched:+resync

TEST_TARGETS += test-buf
LINT_TARGETS += lint-buf
.PHONY: test-buf lint-buf

$(BUF_BUILD)/tb_buf: $(BUF_RTL) $(BUF_TB) $(wildcard rtl/include/*.vh)
	@mkdir -p $(BUF_BUILD)
	$(VERILATOR) $(BUF_VFLAGS) -Mdir $(BUF_BUILD)/obj -o ../tb_buf $(BUF_TB) $(BUF_RTL)

test-buf: $(BUF_BUILD)/tb_buf
	@set -e; for run in $(BUF_RUNS); do \
		seed=$${run%%:*}; rest=$${run#*:}; gearbox=$${rest%%:*}; extra=$${rest#*:}; \
		log=$(BUF_BUILD)/run_$$seed.log; \
		echo "$(BUF_BUILD)/tb_buf +seed=$$seed +gearbox=$$gearbox $$extra"; \
		if ! $(BUF_BUILD)/tb_buf +seed=$$seed +gearbox=$$gearbox $$extra +blocks=6 \
			+verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1; then \
			tail -n 30 $$log; echo "test-buf: FAIL (seed $$seed)"; exit 1; fi; \
		grep '^tb_buf\|^cgf_buf_chk' $$log; \
		grep -q '^PASS tb_buf' $$log || { tail -n 30 $$log; echo "test-buf: FAIL (seed $$seed)"; exit 1; }; \
		grep '^PASS' $$log; \
	done
	@echo "test-buf: PASS"

lint-buf:
	$(VERILATOR) --lint-only -Wall -Irtl/include --top-module cgf_buf $(BUF_RTL)
	$(SLANG) -q -Irtl/include --top cgf_buf $(BUF_RTL)
	$(SLANG) -q -Irtl/include --top tb_buf $(BUF_RTL) $(BUF_TB)
