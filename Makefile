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

# Coverage is taken from the test builds themselves. Each build instruments only the RTL it is
# responsible for (dv/coverage/*.vlt turn off the rest), every test run writes its own file to
# COV_DIR and adds it to COV_FILES, and make coverage merges them. COVERAGE=0 gives plain builds.
# The mutant copies keep the default, so that ccache serves them the objects of the CI builds.
COVERAGE ?= 1
COV_DIR ?= $(BUILD)/coverage
COV_FILES =
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_VLT_ALL := dv/coverage/testbench.vlt
COV_VLT =
COV_CHECK =
ifeq ($(COVERAGE),1)
COV_VFLAGS = --coverage-line --coverage-user $(COV_VLT_ALL) $(COV_VLT) $(COV_CHECK)
COV_CHECKERS := $(filter-out %/cgf_cov_gearbox.sv,$(wildcard dv/checkers/cgf_cov_*.sv))
cov_run = +verilator+coverage+file+$(shell mkdir -p $(COV_DIR))$(COV_DIR)/$(1).dat
else
COV_VFLAGS =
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

# The encoder, transmit framer and RS testbenches run long enough at -O0 that -O1 pays for its longer
# compile (test-rs ran 74 CPU s at -O0 and 5 s at -O1)
VERILATOR_UNIT_RUN_OPT := -MAKEFLAGS OPT_FAST=-O1

# Loops of more than eight passes stay rolled in the testbenches of the large units (the top builds do
# the same, see dv/top/top.mk). The 16-lane and 30-bit loops of cgf_rs, cgf_itr and cgf_rvt would
# otherwise be written out into long flat functions that dominate their compile time.
VERILATOR_UNROLL := --unroll-count 8

# Plusargs added to every unit testbench run. The mutant run gives +first_fail, which stops a
# testbench at its first failed check.
UNIT_PLUSARGS ?=

.PHONY: all ci lint lint-term lint-regen lint-format test elab formal mutants coverage clean
all: ci

# Mutants start once the tests have passed, so that their copies find the unit builds in the cache
ci: lint coverage elab formal
	@$(MAKE) --no-print-directory mutants

# Units whose share of the mutant table runs in CI
MUTANT_UNITS := enc txf bch rxa syn buf itr csr pm rs rvt scr

include $(wildcard dv/*/*.mk dv/unit/*/*.mk)

# Shipped builds
TERM_F := rtl/cgf_term.f
REGEN_F := rtl/cgf_regen.f

lint: $(LINT_TARGETS) lint-term lint-regen lint-format
	@echo "lint: passed"

# Verible format of every RTL module and include file at the formatter's defaults. The generated
# include files are passed through the formatter by their scripts.
RTL_V_FILES := $(sort $(wildcard rtl/*/*.v rtl/*/*/*.v rtl/*/*.vh rtl/*/*/*.vh))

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

# Elaboration check in three levels. Every unit of cgf_core is elaborated and checked on its own,
# then cgf_core with each unit replaced by the unit's paths from inputs to outputs, and then each
# top with the core replaced the same way. A loop through a unit or the core is found one level
# up. The units and the core are elaborated at their defaults, so an instance that gives
# CGF_LOF_FRAMES another value fails the check.
ELAB_OUT := $(BUILD)/elab
ELAB_UNITS := cgf_rxa cgf_syn cgf_itr cgf_bch cgf_rvt cgf_buf cgf_csr_loop cgf_pm cgf_txf cgf_enc \
	cgf_rs cgf_csr
ELAB_SRCS := $(RTL_V_FILES) $(wildcard rtl/include/*.vh rtl/*/*.vh rtl/*.f rtl/*/*.f) \
	syn/elab_check.ys syn/elab_comb.ys syn/elab_loops.ys
ELAB_DEFAULTS := select -assert-none t:cgf_* r:CGF_LOF_FRAMES %i r:CGF_LOF_FRAMES=2568 %d

# read_slang gives a black box every parameter of its module, which the path modules do not take
ELAB_STRIP := awk '/^  cell \\cgf_/ { unit = 1 } /^  end$$/ { unit = 0 } !(unit && /^    parameter /)'

# One level around black boxes: $(1) name, $(2) read_slang arguments, $(3) path modules of the
# black boxes, $(4) commands after the checks
define elab_level
	$(YOSYS) -q -l $(ELAB_OUT)/$(1).log -p 'read_slang $(INC) $(2); $(ELAB_DEFAULTS); write_rtlil $(ELAB_OUT)/$(1).glue.il'
	$(ELAB_STRIP) $(ELAB_OUT)/$(1).glue.il > $(ELAB_OUT)/$(1).bare.il
	$(YOSYS) -q -l $(ELAB_OUT)/$(1).check.log \
		-p 'read_rtlil $(ELAB_OUT)/$(1).bare.il $(3); script syn/elab_check.ys; script syn/elab_loops.ys; $(4)'
endef

elab: $(ELAB_OUT)/cgf_term_top.done $(ELAB_OUT)/cgf_regen_top.done
	@echo "elab: passed"

$(ELAB_OUT)/%.il: $(ELAB_SRCS)
	@mkdir -p $(ELAB_OUT)
	$(YOSYS) -q -l $(ELAB_OUT)/$*.log -p 'read_slang $(INC) -f rtl/cgf_core.f --top $*; script syn/elab_check.ys; script syn/elab_comb.ys; write_rtlil $@'

$(ELAB_OUT)/cgf_core.il: $(ELAB_UNITS:%=$(ELAB_OUT)/%.il)
	$(call elab_level,cgf_core,-f rtl/cgf_core.f --top cgf_core $(ELAB_UNITS:%=--blackboxed-module %),$^,script syn/elab_comb.ys; write_rtlil $@)

$(ELAB_OUT)/cgf_term_top.done: $(ELAB_OUT)/cgf_core.il
	$(call elab_level,cgf_term_top,-f $(TERM_F) --top cgf_term_top --blackboxed-module cgf_core,$<)
	@touch $@

$(ELAB_OUT)/cgf_regen_top.done: $(ELAB_OUT)/cgf_core.il
	$(call elab_level,cgf_regen_top,-f $(REGEN_F) --top cgf_regen_top --blackboxed-module cgf_core,$<)
	@touch $@

mutants:
	scripts/mutants_run.sh $(MUTANT_UNITS)

test: $(TEST_TARGETS)
	@echo "test: all $(words $(TEST_TARGETS)) test targets passed"

# Builds that instrument less than all of their RTL, unit builds with the cover points of their
# unit, and every instrumented build
ifeq ($(COVERAGE),1)
$(TOP_BIN) $(REGEN_BIN): COV_VLT = dv/coverage/top.vlt
$(BUILD)/txf/Vtb_cgf_txf: COV_VLT = dv/coverage/txf.vlt
$(RVT_BUILD)/tb_rvt: COV_VLT = dv/coverage/rvt.vlt
$(TOP_BIN) $(REGEN_BIN): dv/coverage/top.vlt
$(BUILD)/txf/Vtb_cgf_txf: dv/coverage/txf.vlt
$(RVT_BUILD)/tb_rvt: dv/coverage/rvt.vlt

$(TOP_BIN): COV_CHECK = dv/checkers/cgf_cov_gearbox.sv
$(BCH_OUT)/full/Vtb_bch: COV_CHECK = dv/checkers/cgf_cov_bch.sv
$(ITR_OUT)/tb_itr: COV_CHECK = dv/checkers/cgf_cov_itr.sv
$(RVT_BUILD)/tb_rvt: COV_CHECK = dv/checkers/cgf_cov_rvt.sv dv/checkers/cgf_cov_itr.sv
$(BUILD)/rxa/Vtb_cgf_rxa: COV_CHECK = dv/checkers/cgf_cov_rxa.sv
$(BUILD)/txf/Vtb_cgf_txf: COV_CHECK = dv/checkers/cgf_cov_txf.sv
$(TOP_BIN): dv/checkers/cgf_cov_gearbox.sv
$(BCH_OUT)/full/Vtb_bch: dv/checkers/cgf_cov_bch.sv
$(ITR_OUT)/tb_itr: dv/checkers/cgf_cov_itr.sv
$(RVT_BUILD)/tb_rvt: dv/checkers/cgf_cov_rvt.sv dv/checkers/cgf_cov_itr.sv
$(BUILD)/rxa/Vtb_cgf_rxa: dv/checkers/cgf_cov_rxa.sv
$(BUILD)/txf/Vtb_cgf_txf: dv/checkers/cgf_cov_txf.sv

COV_BINS := $(TOP_BIN) $(REGEN_BIN) $(SYN_BUILD)/Vtb_cgf_syn $(ITR_OUT)/tb_itr $(ITR_SMALL_OUT)/tb_itr \
	$(RVT_BUILD)/tb_rvt $(RVT_BUILD)/small/tb_rvt_small $(RS_BUILD)/Vtb_rs $(BCH_OUT)/small/Vtb_bch \
	$(BCH_OUT)/full/Vtb_bch $(BUF_BUILD)/tb_buf $(BUF_BUILD)/small/tb_buf $(BUILD)/enc/Vtb_cgf_enc \
	$(BUILD)/txf/Vtb_cgf_txf $(BUILD)/rxa/Vtb_cgf_rxa $(BUILD)/csr/Vtb_cgf_csr \
	$(BUILD)/csr_loop/Vtb_cgf_csr_loop $(BUILD)/mode/Vtb_mode $(PM_BUILD)/tb_pm $(PM_BUILD)/tb_pm_rs
$(COV_BINS): $(COV_VLT_ALL)

# The reduced builds reach no point of the full design that the full builds miss, so they are built
# plain. Their runs still pass the coverage file, which a plain build ignores.
COV_REDUCED := $(BCH_OUT)/small/Vtb_bch $(ITR_SMALL_OUT)/tb_itr $(RVT_BUILD)/small/tb_rvt_small \
	$(BUF_BUILD)/small/tb_buf
$(COV_REDUCED): COV_VFLAGS =
endif
COV_REPORTED = $(filter-out $(COV_DIR)/%-small.dat $(COV_DIR)/buf-small-%.dat,$(COV_FILES))

# Merged coverage of the test runs, per unit and for the whole design, and the cover points. The
# uncovered lines and branches of every unit go to COV_GAPS. With COV_FIGURES=advisory a figure
# below 90% is printed as FAIL but does not fail the target, and every other check still does.
COV_GAPS := $(BUILD)/cov_gaps.txt
COV_FIGURES ?= required

coverage: test
	$(PYTHON) scripts/coverage_report.py --merged $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  --gaps $(COV_GAPS) $(if $(filter advisory,$(COV_FIGURES)),--figures-advisory) $(sort $(COV_REPORTED))

# SymbiYosys proofs at the reduced size, one target each (dv/formal)
formal: $(FORMAL_TARGETS)
	@test -n "$(strip $(FORMAL_TARGETS))" || { echo "formal: no proofs defined" >&2; exit 1; }
	@echo "formal: all $(words $(FORMAL_TARGETS)) proofs passed"

clean:
	rm -rf $(BUILD)
