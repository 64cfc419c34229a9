# cgf_syn unit test and lint

SYN_BUILD := $(BUILD)/syn
SYN_RTL_F := rtl/syn/cgf_syn.f
SYN_TB := dv/checkers/cgf_syn_chk.sv dv/unit/syn/tb_cgf_syn.sv
SYN_SEED ?= 1
SYN_MODEL_SRCS := $(addprefix dv/model/,cgf_gf.c cgf_code.c cgf_dec.c cgf_rs.c cgf_stream.c cgf_model_dpi.c)

TEST_TARGETS += test-syn
COV_FILES += $(COV_DIR)/syn.dat
LINT_TARGETS += lint-syn

.PHONY: test-syn lint-syn

# The C reference model is compiled in for a second opinion on every good block
$(SYN_BUILD)/Vtb_cgf_syn: $(shell sed -n 's/^rtl/rtl/p' $(SYN_RTL_F)) rtl/syn/cgf_syn_func.vh $(SYN_TB) $(SYN_MODEL_SRCS) \
		dv/model/cgf_model.h dv/model/cgf_model_dpi.h dv/model/cgf_model_dpi.svh dv/unit/syn/syn.mk
	@mkdir -p $(SYN_BUILD)
	$(VERILATOR) --binary $(COV_VFLAGS) --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Idv/model \
	  -f $(SYN_RTL_F) $(SYN_TB) $(SYN_MODEL_SRCS) --top-module tb_cgf_syn \
	  -CFLAGS "-O1 -I$(CURDIR)/dv/model" --Mdir $(SYN_BUILD) -o Vtb_cgf_syn

# Random initial state for every register, so nothing can rely on initial values
test-syn: $(SYN_BUILD)/Vtb_cgf_syn
	$(SYN_BUILD)/Vtb_cgf_syn +seed=$(SYN_SEED) +verilator+rand+reset+2 +verilator+seed+$(SYN_SEED) \
	  $(call cov_run,syn)

# Include files define the constants of every unit, so most are unused in any one module
lint-syn:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -f $(SYN_RTL_F) --top-module cgf_syn
	$(SLANG) -q --top cgf_syn -f $(SYN_RTL_F)
