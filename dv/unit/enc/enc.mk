# Product encoder unit test and lint
TEST_TARGETS += test-enc
COV_FILES += $(COV_DIR)/enc.dat
LINT_TARGETS += lint-enc

ENC_RTL := rtl/lib/cgf_ram_1r1w.v rtl/enc/cgf_enc_row.v rtl/enc/cgf_enc_col.v rtl/enc/cgf_enc.v
ENC_INC := -Irtl/include -Irtl/enc
ENC_TB := dv/unit/enc/tx_pattern_pkg.sv dv/checkers/cgf_enc_chk.sv dv/unit/cgf_first_fail.sv dv/unit/enc/tb_cgf_enc.sv dv/unit/enc/cgf_enc_ref.c

.PHONY: test-enc lint-enc

$(BUILD)/enc/Vtb_cgf_enc: $(ENC_RTL) $(ENC_TB) dv/unit/enc/cgf_enc_ref.h \
		$(wildcard rtl/include/*.vh rtl/enc/*.vh)
	@mkdir -p $(BUILD)/enc
	$(VERILATOR) --binary $(COV_VFLAGS) --timing --assert -j 2 -Wno-fatal $(ENC_INC) \
	  --top-module tb_cgf_enc -Mdir $(BUILD)/enc -o Vtb_cgf_enc \
	  -CFLAGS "-I$(CURDIR)/dv/unit/enc" $(VERILATOR_UNIT_RUN_OPT) \
	  $(ENC_RTL) $(ENC_TB) \
	  > $(BUILD)/enc/build.log 2>&1 || (tail -40 $(BUILD)/enc/build.log; exit 1)

test-enc: $(BUILD)/enc/Vtb_cgf_enc
	$< $(UNIT_PLUSARGS) $(call cov_run,enc)

lint-enc:
	$(VERILATOR) --lint-only -Wall $(ENC_INC) --top-module cgf_enc $(ENC_RTL)
	$(SLANG) -q $(ENC_INC) --top cgf_enc $(ENC_RTL)
