# Transmit framer test (framer and encoder together) and lint
TEST_TARGETS += test-txf
COV_FILES += $(COV_DIR)/txf.dat
LINT_TARGETS += lint-txf

TXF_RTL := rtl/scr/cgf_scr_key.v rtl/txf/cgf_txf_inj.v rtl/txf/cgf_txf_mode.v rtl/txf/cgf_txf.v
TXF_TB_RTL := rtl/lib/cgf_ram_1r1w.v rtl/enc/cgf_enc_row.v rtl/enc/cgf_enc_col.v rtl/enc/cgf_enc.v $(TXF_RTL)
TXF_TB := dv/unit/enc/tx_pattern_pkg.sv dv/checkers/cgf_enc_chk.sv dv/checkers/cgf_txf_chk.sv dv/unit/cgf_first_fail.sv dv/unit/txf/tb_cgf_txf.sv \
	dv/unit/enc/cgf_enc_ref.c dv/unit/txf/cgf_txf_ref.c

.PHONY: test-txf lint-txf

$(BUILD)/txf/Vtb_cgf_txf: $(TXF_TB_RTL) $(TXF_TB) $(MODEL_DPI_LIB) dv/unit/enc/cgf_enc_ref.h \
		$(wildcard rtl/include/*.vh rtl/enc/*.vh dv/model/*.h dv/model/*.svh)
	@mkdir -p $(BUILD)/txf
	$(VERILATOR) --binary $(COV_VFLAGS) --timing --assert -j 2 -Wno-fatal -Irtl/include -Irtl/enc -Idv/model \
	  --top-module tb_cgf_txf -Mdir $(BUILD)/txf -o Vtb_cgf_txf \
	  -CFLAGS "-I$(CURDIR)/dv/unit/enc -I$(CURDIR)/dv/model" $(VERILATOR_UNIT_RUN_OPT) \
	  $(TXF_TB_RTL) $(TXF_TB) $(CURDIR)/$(MODEL_DPI_LIB) \
	  > $(BUILD)/txf/build.log 2>&1 || (tail -40 $(BUILD)/txf/build.log; exit 1)

test-txf: $(BUILD)/txf/Vtb_cgf_txf
	$< $(UNIT_PLUSARGS) $(call cov_run,txf)

lint-txf:
	$(VERILATOR) --lint-only -Wall -Irtl/include --top-module cgf_txf $(TXF_RTL)
	$(SLANG) -q -Irtl/include --top cgf_txf $(TXF_RTL)
