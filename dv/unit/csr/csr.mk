# Register file unit test, register header check and lint
TEST_TARGETS += test-csr
COV_FILES += $(COV_DIR)/csr.dat $(COV_DIR)/csr-loop.dat
LINT_TARGETS += lint-csr

CSR_RTL := rtl/lib/cgf_rst_sync.v rtl/lib/cgf_sync.v $(addprefix rtl/csr/,cgf_csr_rst.v cgf_csr.v)
CSR_LOOP_RTL := rtl/lib/cgf_ram_1r1w.v rtl/csr/cgf_csr_loop.v

.PHONY: test-csr lint-csr

$(BUILD)/csr/Vtb_cgf_csr: $(CSR_RTL) dv/checkers/cgf_csr_chk.sv dv/unit/cgf_first_fail.sv dv/unit/csr/tb_cgf_csr.sv
	@mkdir -p $(BUILD)/csr
	$(VERILATOR) --binary $(COV_VFLAGS) --timing --assert -j 2 -Wno-fatal -Irtl/include \
	  --top-module tb_cgf_csr -Mdir $(BUILD)/csr -o Vtb_cgf_csr $(VERILATOR_UNIT_OPT) \
	  $(CSR_RTL) dv/checkers/cgf_csr_chk.sv dv/unit/cgf_first_fail.sv dv/unit/csr/tb_cgf_csr.sv \
	  > $(BUILD)/csr/build.log 2>&1 || (tail -40 $(BUILD)/csr/build.log; exit 1)

$(BUILD)/csr_loop/Vtb_cgf_csr_loop: $(CSR_LOOP_RTL) dv/unit/cgf_first_fail.sv dv/unit/csr/tb_cgf_csr_loop.sv
	@mkdir -p $(BUILD)/csr_loop
	$(VERILATOR) --binary $(COV_VFLAGS) --timing --assert -j 2 -Wno-fatal -Irtl/include \
	  --top-module tb_cgf_csr_loop -Mdir $(BUILD)/csr_loop -o Vtb_cgf_csr_loop $(VERILATOR_UNIT_OPT) \
	  $(CSR_LOOP_RTL) dv/unit/cgf_first_fail.sv dv/unit/csr/tb_cgf_csr_loop.sv \
	  > $(BUILD)/csr_loop/build.log 2>&1 || (tail -40 $(BUILD)/csr_loop/build.log; exit 1)

# The register header is compiled on its own so that it cannot rot
test-csr: $(BUILD)/csr/Vtb_cgf_csr $(BUILD)/csr_loop/Vtb_cgf_csr_loop
	gcc -fsyntax-only -Wall -Wextra -Werror -x c sw/cgf_regs.h
	$(BUILD)/csr/Vtb_cgf_csr +verilator+rand+reset+2 +verilator+seed+5 $(UNIT_PLUSARGS) $(call cov_run,csr) > $(BUILD)/csr/test.log 2>&1 \
	  || { tail -30 $(BUILD)/csr/test.log; echo "test-csr: FAIL"; exit 1; }
	@grep -q '^PASS' $(BUILD)/csr/test.log || { tail -30 $(BUILD)/csr/test.log; echo "test-csr: FAIL (no PASS line)"; exit 1; }
	@grep -E '^(PASS|ERROR)' $(BUILD)/csr/test.log
	$(BUILD)/csr_loop/Vtb_cgf_csr_loop +verilator+rand+reset+2 +verilator+seed+6 $(UNIT_PLUSARGS) $(call cov_run,csr-loop) > $(BUILD)/csr_loop/test.log 2>&1 \
	  || { tail -30 $(BUILD)/csr_loop/test.log; echo "test-csr: FAIL (loop)"; exit 1; }
	@grep -q '^PASS' $(BUILD)/csr_loop/test.log || { tail -30 $(BUILD)/csr_loop/test.log; echo "test-csr: FAIL (loop, no PASS line)"; exit 1; }
	@grep -E '^(PASS|ERROR|csr loop)' $(BUILD)/csr_loop/test.log

lint-csr:
	$(VERILATOR) --lint-only -Wall -Irtl/include $(VLT_WAIVERS) --top-module cgf_csr $(CSR_RTL)
	$(SLANG) -q -Irtl/include --top cgf_csr $(CSR_RTL)
	$(VERILATOR) --lint-only -Wall -Irtl/include $(VLT_WAIVERS) --top-module cgf_csr_loop $(CSR_LOOP_RTL)
	$(SLANG) -q -Irtl/include --top cgf_csr_loop $(CSR_LOOP_RTL)
