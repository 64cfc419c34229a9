# Iteration scheduler unit test and lint
ITR_BUILD := $(BUILD)/itr
ITR_INC := -Irtl/include -Irtl/itr
ITR_RTL := $(shell cat rtl/itr/cgf_itr.f)
ITR_TB := dv/unit/itr/itr_tb_pkg.sv dv/unit/itr/itr_bch_model.sv dv/checkers/cgf_itr_chk.sv \
	dv/unit/itr/tb_itr.sv
# ITR_BCH=rtl runs the test against the solver unit, the default is the testbench solver model
ITR_BCH ?= model
ITR_BCH_SRC := $(if $(filter rtl,$(ITR_BCH)),$(wildcard rtl/bch/*.v))
ITR_DEFS := $(if $(ITR_BCH_SRC),+define+ITR_REAL_BCH)
ITR_SEED ?= 1
# The C model is compared at every half-pass boundary once it is in the tree, ITR_MODEL=0 leaves it out
ITR_MODEL ?= $(if $(wildcard dv/model/cgf_model_dpi.c),1,0)
ITR_MODEL_SRC := $(if $(filter 1,$(ITR_MODEL)),$(addprefix dv/model/,cgf_gf.c cgf_code.c cgf_dec.c cgf_rs.c \
	cgf_stream.c cgf_model_dpi.c))
ITR_MODEL_FLAGS := $(if $(ITR_MODEL_SRC),+define+ITR_MODEL -Idv/model -CFLAGS "-I$(CURDIR)/dv/model")
ITR_OUT := $(ITR_BUILD)/$(ITR_BCH)_model$(ITR_MODEL)

# Shared include files carry constants for every unit, so unused ones are expected here
ITR_LINT_WAIVE := -Wno-UNUSEDPARAM

TEST_TARGETS += test-itr
LINT_TARGETS += lint-itr
.PHONY: test-itr lint-itr

$(ITR_OUT)/tb_itr: $(ITR_RTL) $(ITR_TB) $(ITR_BCH_SRC) $(ITR_MODEL_SRC) \
		$(wildcard rtl/include/*.vh rtl/itr/*.vh dv/model/*.h dv/model/*.svh)
	@mkdir -p $(ITR_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique $(ITR_INC) $(ITR_DEFS) $(ITR_MODEL_FLAGS) \
		--top-module tb_itr -Mdir $(ITR_OUT) -o tb_itr \
		$(ITR_TB) $(ITR_RTL) $(ITR_BCH_SRC) $(ITR_MODEL_SRC)

test-itr: $(ITR_OUT)/tb_itr
	$(ITR_OUT)/tb_itr +verilator+seed+$(ITR_SEED) +verilator+rand+reset+2 \
		| tee $(ITR_OUT).log
	@grep -q '^PASS tb_itr' $(ITR_OUT).log

lint-itr:
	$(VERILATOR) --lint-only -Wall $(ITR_LINT_WAIVE) $(ITR_INC) --top-module cgf_itr $(ITR_RTL)
	$(SLANG) -q $(ITR_INC) --top cgf_itr $(ITR_RTL)
