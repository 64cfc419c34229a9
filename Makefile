# Cagayan-FEC build and test entry points
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
BUILD ?= build

INC := -Irtl/include
TEST_TARGETS :=
LINT_TARGETS :=
VLT_WAIVERS := rtl/lint_waivers.vlt

.PHONY: all ci lint test elab mutants clean
all: ci
ci: lint test elab mutants

# Units whose share of the mutant table runs in CI
MUTANT_UNITS := enc txf bch rxa syn buf itr csr pm rs rvt scr

include $(wildcard dv/*/*.mk dv/unit/*/*.mk)

# Shipped builds
TERM_F := rtl/cgf_term.f

lint: $(LINT_TARGETS) lint-term
	@echo "lint: passed"

# The include files hold the whole set of shared constants and each module uses part of
# them, so unused localparams are waived for the whole build (UNUSEDPARAM)
lint-term:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(INC) $(VLT_WAIVERS) -f $(TERM_F) --top-module cgf_term_top
	$(SLANG) -q $(INC) -f $(TERM_F) --top cgf_term_top

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/term.log -p 'read_slang $(INC) -f $(TERM_F) --top cgf_term_top; script syn/elab_check.ys'
	@echo "elab: passed"

mutants:
	scripts/mutants_run.sh $(MUTANT_UNITS)

test: $(TEST_TARGETS)
	@echo "test: all $(words $(TEST_TARGETS)) test targets passed"

clean:
	rm -rf $(BUILD)
