# Cagayan-FEC build and test entry points
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
VERIBLE_FORMAT ?= verible-verilog-format
BUILD ?= build

INC := -Irtl/include
TEST_TARGETS :=
LINT_TARGETS :=
FORMAL_TARGETS :=
VLT_WAIVERS := rtl/lint_waivers.vlt

# With COVERAGE=1 every simulation build collects line, branch and cover point coverage, and every
# test run writes its own file to COV_DIR and adds it to COV_FILES. make coverage sets it for a build
# of its own below $(BUILD)/cov, so the CI builds stay uninstrumented.
COVERAGE ?= 0
COV_DIR ?= $(BUILD)/coverage
COV_FILES =
COV_EXCLUSIONS := dv/coverage/exclusions.txt
ifeq ($(COVERAGE),1)
COV_VFLAGS := --coverage-line --coverage-user
COV_CHECKERS := $(wildcard dv/checkers/cgf_cov_*.sv)
cov_run = +verilator+coverage+file+$(shell mkdir -p $(COV_DIR))$(COV_DIR)/$(1).dat
else
COV_VFLAGS :=
COV_CHECKERS :=
cov_run =
endif

# Verilator's C++ compiles go through ccache when it is installed. Paths are hashed relative to the
# work tree, so a mutant copy below build/ reuses every object its one-line change leaves alone.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Unit testbenches run for seconds and their builds dominate, so the generated C++ of those builds
# is compiled without optimization (Verilator's slow-path code already is)
VERILATOR_UNIT_OPT := -MAKEFLAGS OPT_FAST=-O0

.PHONY: all ci lint lint-term lint-regen lint-format test elab formal mutants coverage clean
all: ci

# Mutants start once the tests have passed, so that their copies find the unit builds in the cache
ci: lint test elab formal
	@$(MAKE) --no-print-directory mutants

# Units whose share of the mutant table runs in CI
MUTANT_UNITS := enc txf bch rxa syn buf itr csr pm rs rvt scr

include $(wildcard dv/*/*.mk dv/unit/*/*.mk)

# Shipped builds
TERM_F := rtl/cgf_term.f
REGEN_F := rtl/cgf_regen.f

lint: $(LINT_TARGETS) lint-term lint-regen lint-format
	@echo "lint: passed"

# Verible format of every RTL module at the formatter's defaults. The include files are not
# checked, because the formatter lays out a function or table outside a module differently.
RTL_V_FILES := $(sort $(wildcard rtl/*/*.v rtl/*/*/*.v))

lint-format:
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "lint-format: $(VERIBLE_FORMAT) not found" >&2; exit 1; }
	@bad=0; for f in $(RTL_V_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$f >/dev/null 2>&1 || { echo "lint-format: $$f differs from its Verible format"; bad=$$((bad + 1)); }; \
	done; \
	test $$bad -eq 0 || { echo "lint-format: FAIL ($$bad of $(words $(RTL_V_FILES)) files)"; exit 1; }
	@echo "lint-format: $(words $(RTL_V_FILES)) files formatted"

# The include files hold the whole set of shared constants and each module uses part of
# them, so unused localparams are waived for the whole build (UNUSEDPARAM)
lint-term:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(INC) $(VLT_WAIVERS) -f $(TERM_F) --top-module cgf_term_top
	$(SLANG) -q $(INC) -f $(TERM_F) --top cgf_term_top

lint-regen:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(INC) $(VLT_WAIVERS) -f $(REGEN_F) --top-module cgf_regen_top
	$(SLANG) -q $(INC) -f $(REGEN_F) --top cgf_regen_top

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/term.log -p 'read_slang $(INC) -f $(TERM_F) --top cgf_term_top; script syn/elab_check.ys'
	$(YOSYS) -q -l $(BUILD)/elab/regen.log -p 'read_slang $(INC) -f $(REGEN_F) --top cgf_regen_top; script syn/elab_check.ys'
	@echo "elab: passed"

mutants:
	scripts/mutants_run.sh $(MUTANT_UNITS)

test: $(TEST_TARGETS)
	@echo "test: all $(words $(TEST_TARGETS)) test targets passed"

# Merged coverage of the test runs, per unit and for the whole design, and the cover points
COV_BUILD := $(BUILD)/cov

coverage:
	$(MAKE) --no-print-directory test COVERAGE=1 BUILD=$(COV_BUILD) COV_DIR=$(COV_BUILD)/coverage
	$(PYTHON) scripts/coverage_report.py --merged $(COV_BUILD)/coverage/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) $(sort $(subst $(COV_DIR)/,$(COV_BUILD)/coverage/,$(COV_FILES)))

# SymbiYosys proofs at the reduced size, one target each (dv/formal)
formal: $(FORMAL_TARGETS)
	@test -n "$(strip $(FORMAL_TARGETS))" || { echo "formal: no proofs defined" >&2; exit 1; }
	@echo "formal: all $(words $(FORMAL_TARGETS)) proofs passed"

clean:
	rm -rf $(BUILD)
