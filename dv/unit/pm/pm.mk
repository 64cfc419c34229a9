# cgf_pm unit test and lint
PM_BUILD := $(BUILD)/pm
PM_RTL := $(shell cat rtl/pm/cgf_pm.f)
PM_TB := dv/checkers/cgf_pm_chk.sv dv/unit/cgf_first_fail.sv dv/unit/pm/tb_pm.sv
# -O1 builds in about two thirds of the CPU time of -O2, and the runs take a few seconds more
PM_VFLAGS = --binary $(COV_VFLAGS) --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
	--x-assign unique --x-initial unique --top-module tb_pm -MAKEFLAGS OPT_FAST=-O1
PM_SEEDS := 1 2 3

# Buffer RS records to monitor row events
PM_RS_RTL := rtl/lib/cgf_ram_1r1w.v rtl/buf/cgf_buf_rs.v rtl/pm/cgf_pm_popcnt.v rtl/pm/cgf_pm_rs.v
PM_RS_TB := dv/unit/cgf_first_fail.sv dv/unit/pm/tb_pm_rs.sv

TEST_TARGETS += test-pm
COV_FILES += $(foreach s,$(PM_SEEDS),$(COV_DIR)/pm-$(s).dat $(COV_DIR)/pm-rs-$(s).dat)
LINT_TARGETS += lint-pm
.PHONY: test-pm lint-pm

$(PM_BUILD)/tb_pm: $(PM_RTL) $(PM_TB) $(wildcard rtl/include/*.vh) rtl/pm/cgf_pm.f
	@mkdir -p $(PM_BUILD)
	$(VERILATOR) $(PM_VFLAGS) -Mdir $(PM_BUILD)/obj -o ../tb_pm $(PM_TB) $(PM_RTL)

$(PM_BUILD)/tb_pm_rs: $(PM_RS_RTL) $(PM_RS_TB) $(wildcard rtl/include/*.vh)
	@mkdir -p $(PM_BUILD)
	$(VERILATOR) $(subst tb_pm,tb_pm_rs,$(PM_VFLAGS)) -Mdir $(PM_BUILD)/obj_rs -o ../tb_pm_rs \
		$(PM_RS_TB) $(PM_RS_RTL)

# Random initial state for every register, one run per seed
test-pm: $(PM_BUILD)/tb_pm $(PM_BUILD)/tb_pm_rs
	@set -e; for seed in $(PM_SEEDS); do \
		log=$(PM_BUILD)/run_$$seed.log; \
		if ! $(PM_BUILD)/tb_pm +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(UNIT_PLUSARGS) \
			$(call cov_run,pm-$$seed) > $$log 2>&1; then \
			tail -n 30 $$log; echo "test-pm: FAIL (seed $$seed)"; exit 1; fi; \
		grep '^tb_pm\|^cgf_pm_chk' $$log; \
		grep -q '^PASS: tb_pm' $$log || { tail -n 30 $$log; echo "test-pm: FAIL (seed $$seed)"; exit 1; }; \
		grep '^PASS' $$log; \
		log=$(PM_BUILD)/run_rs_$$seed.log; \
		if ! $(PM_BUILD)/tb_pm_rs +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(UNIT_PLUSARGS) \
			$(call cov_run,pm-rs-$$seed) > $$log 2>&1; then \
			tail -n 30 $$log; echo "test-pm: FAIL (tb_pm_rs seed $$seed)"; exit 1; fi; \
		grep '^tb_pm_rs' $$log; \
		grep -q '^PASS: tb_pm_rs' $$log || { tail -n 30 $$log; echo "test-pm: FAIL (tb_pm_rs seed $$seed)"; exit 1; }; \
		grep '^PASS' $$log; \
	done
	@echo "test-pm: PASS"

lint-pm:
	$(VERILATOR) --lint-only -Wall -Irtl/include --top-module cgf_pm $(PM_RTL)
	$(SLANG) -q -Irtl/include --top cgf_pm $(PM_RTL)
	$(SLANG) -q -Irtl/include --top tb_pm $(PM_RTL) $(PM_TB)
	$(SLANG) -q -Irtl/include --top tb_pm_rs $(PM_RS_RTL) $(PM_RS_TB)
