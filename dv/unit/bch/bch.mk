# cgf_bch unit test and lint
TEST_TARGETS += test-bch
LINT_TARGETS += lint-bch

IVERILOG ?= iverilog
VVP ?= vvp

BCH_DIR := dv/unit/bch
BCH_OUT := $(BUILD)/bch
BCH_RTL := $(shell cat rtl/bch/cgf_bch.f)
BCH_TB := dv/checkers/cgf_bch_chk.sv dv/unit/cgf_first_fail.sv $(BCH_DIR)/tb_bch.sv $(BCH_DIR)/bch_ref.c
BCH_VFLAGS = --binary $(COV_VFLAGS) --timing --assert -j 2 -Irtl/include \
	--x-assign unique --x-initial unique --top-module tb_bch $(VERILATOR_UNIT_OPT)

.PHONY: test-bch test-bch-small test-bch-full test-bch-xprop lint-bch

test-bch: test-bch-small test-bch-full test-bch-xprop
	@echo "test-bch: PASS"

$(BCH_OUT)/small/Vtb_bch: $(BCH_RTL) $(BCH_TB) rtl/include/*.vh
	@mkdir -p $(BCH_OUT)/small
	$(VERILATOR) $(BCH_VFLAGS) +define+CGF_SMALL -Mdir $(BCH_OUT)/small $(BCH_RTL) $(BCH_TB)

# The full-size build also compares every component with the C reference model
$(BCH_OUT)/full/Vtb_bch: $(BCH_RTL) $(BCH_TB) rtl/include/*.vh $(MODEL_DPI_LIB) dv/model/*.h \
		dv/model/cgf_model_dpi.svh
	@mkdir -p $(BCH_OUT)/full
	$(VERILATOR) $(BCH_VFLAGS) -Idv/model -CFLAGS -I$(CURDIR)/dv/model -Mdir $(BCH_OUT)/full \
		$(BCH_RTL) $(BCH_TB) $(CURDIR)/$(MODEL_DPI_LIB)

COV_FILES += $(COV_DIR)/bch-small.dat $(COV_DIR)/bch-full.dat

test-bch-small: $(BCH_OUT)/small/Vtb_bch
	$< +seed=1 +verilator+seed+1 +verilator+rand+reset+2 $(UNIT_PLUSARGS) $(call cov_run,bch-small)

test-bch-full: $(BCH_OUT)/full/Vtb_bch
	$< +seed=1 +verilator+seed+1 +verilator+rand+reset+2 $(UNIT_PLUSARGS) $(call cov_run,bch-full)

# Icarus starts every flop at X, which Verilator cannot show
test-bch-xprop: $(BCH_RTL) $(BCH_DIR)/tb_bch_xprop.v
	@mkdir -p $(BCH_OUT)
	$(IVERILOG) -g2005 -Wall -Irtl/include -DCGF_SMALL -o $(BCH_OUT)/xprop_small.vvp \
		$(BCH_RTL) $(BCH_DIR)/tb_bch_xprop.v
	$(VVP) -n $(BCH_OUT)/xprop_small.vvp
	$(IVERILOG) -g2005 -Wall -Irtl/include -o $(BCH_OUT)/xprop_full.vvp \
		$(BCH_RTL) $(BCH_DIR)/tb_bch_xprop.v
	$(VVP) -n $(BCH_OUT)/xprop_full.vvp

lint-bch:
	$(VERILATOR) --lint-only -Wall -Irtl/include --top-module cgf_bch $(BCH_RTL)
	$(VERILATOR) --lint-only -Wall -Irtl/include +define+CGF_SMALL --top-module cgf_bch $(BCH_RTL)
	$(SLANG) -Irtl/include --top cgf_bch $(BCH_RTL)
	$(SLANG) -Irtl/include -D CGF_SMALL --top cgf_bch $(BCH_RTL)
	$(SLANG) -Irtl/include -Idv/model --top tb_bch $(BCH_RTL) $(BCH_DIR)/tb_bch.sv \
		dv/checkers/cgf_bch_chk.sv dv/unit/cgf_first_fail.sv
	$(SLANG) -Irtl/include -D CGF_SMALL --top tb_bch $(BCH_RTL) $(BCH_DIR)/tb_bch.sv \
		dv/checkers/cgf_bch_chk.sv dv/unit/cgf_first_fail.sv
