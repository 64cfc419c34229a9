# Reverting unit test and lint
RVT_BUILD := $(BUILD)/rvt
RVT_INC := -Irtl/include -Irtl/itr
RVT_RTL := $(shell cat rtl/rvt/cgf_rvt.f)
RVT_ITR_RTL := $(shell cat rtl/itr/cgf_itr.f)
RVT_TB := dv/unit/itr/itr_tb_pkg.sv dv/unit/itr/itr_bch_model.sv dv/checkers/cgf_itr_chk.sv \
	dv/checkers/cgf_rvt_chk.sv dv/unit/rvt/tb_rvt.sv
RVT_MODEL_SRC := $(addprefix dv/model/,cgf_gf.c cgf_code.c cgf_dec.c cgf_rs.c cgf_stream.c cgf_model_dpi.c)
RVT_SEED ?= 1
# Seeded model blocks per BER
RVT_BLOCKS ?= 2

RVT_LINT_WAIVE := -Wno-UNUSEDPARAM

TEST_TARGETS += test-rvt
LINT_TARGETS += lint-rvt
.PHONY: test-rvt lint-rvt

$(RVT_BUILD)/tb_rvt: $(RVT_RTL) $(RVT_ITR_RTL) $(RVT_TB) $(RVT_MODEL_SRC) \
		$(wildcard rtl/include/*.vh rtl/itr/*.vh dv/model/*.h dv/model/*.svh)
	@mkdir -p $(RVT_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique $(RVT_INC) -Idv/model -CFLAGS "-I$(CURDIR)/dv/model" \
		--top-module tb_rvt -Mdir $(RVT_BUILD)/obj -o ../tb_rvt \
		$(RVT_TB) $(RVT_ITR_RTL) $(RVT_RTL) $(RVT_MODEL_SRC)

test-rvt: $(RVT_BUILD)/tb_rvt
	$(RVT_BUILD)/tb_rvt +blocks=$(RVT_BLOCKS) +verilator+seed+$(RVT_SEED) +verilator+rand+reset+2 \
		| tee $(RVT_BUILD)/tb_rvt.log
	@grep -q '^PASS tb_rvt' $(RVT_BUILD)/tb_rvt.log

lint-rvt:
	$(VERILATOR) --lint-only -Wall $(RVT_LINT_WAIVE) -Irtl/include --top-module cgf_rvt $(RVT_RTL)
	$(SLANG) -q -Irtl/include --top cgf_rvt $(RVT_RTL)
