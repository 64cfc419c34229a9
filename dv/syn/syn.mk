# ASAP7 synthesis, static timing and layout through ORFS. These run outside CI.
STA ?= sta

SYNTH_OUT := $(BUILD)/synth
SYNTH_UNITS := enc txf bch rxa syn itr buf rvt rs pm csr regen_link
SYNTH_THREADS ?= 2
SYNTH_MEM_KB ?= 8000000
SYNTH_TERM_MEM_KB ?= 14000000
SYNTH_TERM_TIMEOUT ?= 4h
SYNTH_PNR_MEM_KB ?= 14000000
PNR_THREADS ?= 3
# OpenSTA's threads wait by spinning, which slows it down on a loaded machine
STA_THREADS ?= 1
STA_TIMEOUT ?= 2h

SYNTH_RAMS := rtl/lib/asap7/cgf_ram_1p.v rtl/lib/asap7/cgf_ram_1r1w.v \
	rtl/lib/asap7/cgf_asap7_sp.v rtl/lib/asap7/cgf_asap7_rf.v
# Every run reads the whole RTL, and slang elaborates only the top it is given
SYNTH_FILES = $(SYNTH_RAMS) $(filter-out rtl/lib/cgf_ram_%,$(sort $(filter rtl/%.v,$(shell cat rtl/cgf_core.f rtl/cgf_term.f rtl/cgf_regen.f))))
SYNTH_INCDIRS := rtl/include rtl/enc rtl/syn rtl/itr rtl/rs

# Units kept as black boxes when a top is synthesized
SYNTH_TOP_BLACKBOXES := cgf_enc cgf_txf cgf_rxa cgf_syn cgf_bch cgf_itr cgf_buf cgf_rvt cgf_rs cgf_pm cgf_csr

ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_MACRO_LIBS := $(wildcard $(ASAP7_LIB)/fakeram7_*.lib $(ASAP7_LIB)/fakeregfile_*.lib)
SYNTH_WC_LIBS := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz) $(SYNTH_MACRO_LIBS)
SYNTH_BC_LIBS := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,AO_RVT_FF_nldm_211120.lib.gz \
	INVBUF_RVT_FF_nldm_220122.lib.gz OA_RVT_FF_nldm_211120.lib.gz SEQ_RVT_FF_nldm_220123.lib \
	SIMPLE_RVT_FF_nldm_211120.lib.gz) $(SYNTH_MACRO_LIBS)

# ORFS call: $(1) top, $(2) work folder, $(3) target and extras, $(4) memory limit in KB,
# $(5) command prefix, $(6) threads. ABC can hang with a long TMPDIR, so it is set to /tmp.
define orfs_run
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at the ORFS flow folder))
	@mkdir -p $(2)
	ulimit -v $(4) && TMPDIR=/tmp $(5) $(MAKE) --no-print-directory -C $(FLOW_HOME) \
		DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(2) \
		NUM_CORES=$(if $(6),$(6),$(SYNTH_THREADS)) CGF_ROOT=$(CURDIR) CGF_TOP=$(1) \
		CGF_FILES="$(addprefix $(CURDIR)/,$(SYNTH_FILES))" \
		CGF_INCDIRS="$(addprefix $(CURDIR)/,$(SYNTH_INCDIRS))" $(3)
endef

# Timing of a netlist: $(1) top, $(2) work folder. A run that fails or times out leaves no
# timing.txt behind.
define sta_run
	@rm -f $(2)/timing.txt
	CGF_NETLIST=$(2)/results/asap7/$(1)/base/1_2_yosys.v CGF_TOP=$(1) CGF_SDC=syn/cgf.sdc \
		CGF_REPORT=$(2)/timing.txt CGF_WC_LIBS="$(SYNTH_WC_LIBS)" CGF_BC_LIBS="$(SYNTH_BC_LIBS)" \
		timeout $(STA_TIMEOUT) $(STA) -no_init -no_splash -threads $(STA_THREADS) -exit syn/sta.tcl \
		> $(2)/sta.log 2>&1 || (tail -20 $(2)/sta.log; echo "sta: FAIL"; rm -f $(2)/timing.txt; exit 1)
	@echo "$(1):"; cat $(2)/timing.txt
endef

# RAM wrappers and macro models against a reference array, in CI
TEST_TARGETS += test-asap7-ram
ASAP7_RAM_SRC := $(SYNTH_RAMS) $(wildcard rtl/lib/asap7/models/*.v) dv/syn/tb_asap7_ram.sv
ASAP7_RAM_INC := rtl/include/cgf_asap7_pick.vh

$(SYNTH_OUT)/ramtest/Vtb_asap7_ram: $(ASAP7_RAM_SRC) $(ASAP7_RAM_INC)
	@mkdir -p $(SYNTH_OUT)/ramtest
	$(VERILATOR) --binary --timing --assert -j 2 --top-module tb_asap7_ram -Irtl/include -Mdir $(SYNTH_OUT)/ramtest \
		-o Vtb_asap7_ram $(VERILATOR_UNIT_OPT) $(ASAP7_RAM_SRC)

test-asap7-ram: $(SYNTH_OUT)/ramtest/Vtb_asap7_ram
	$< +verilator+seed+1

.PHONY: synth synth-regen synth-units test-asap7-ram

synth-units: $(addprefix synth-,$(SYNTH_UNITS))

# A unit or any module below it, flat. The -small variants build with CGF_SMALL.
synth-%-small:
	$(call orfs_run,cgf_$*,$(SYNTH_OUT)/$*-small,CGF_DEFINES="-D CGF_SMALL" synth,$(SYNTH_MEM_KB))
	$(call sta_run,cgf_$*,$(SYNTH_OUT)/$*-small)

synth-%:
	$(call orfs_run,cgf_$*,$(SYNTH_OUT)/$*,synth,$(SYNTH_MEM_KB))
	$(call sta_run,cgf_$*,$(SYNTH_OUT)/$*)

# Timing again on the last netlist, after a change to the SDC or syn/sta.tcl
sta-%:
	$(call sta_run,$(if $(filter term regen,$*),cgf_$*_top,cgf_$(firstword $(subst -, ,$*))),$(SYNTH_OUT)/$*)

# The scheduler in parts: its own logic here with the state and flip modules as black
# boxes, and those two through synth-itr_state and synth-itr_flip
synth-itr-own:
	$(call orfs_run,cgf_itr,$(SYNTH_OUT)/itr-own,CGF_BLACKBOXES="cgf_itr_state cgf_itr_flip" synth,$(SYNTH_MEM_KB))
	$(call sta_run,cgf_itr,$(SYNTH_OUT)/itr-own)

# The tops with every unit as a black box, so that the glue in cgf_core, the tops and the
# loopback path is timed against the unit port budgets
synth:
	$(call orfs_run,cgf_term_top,$(SYNTH_OUT)/term,CGF_BLACKBOXES="$(SYNTH_TOP_BLACKBOXES)" synth,$(SYNTH_MEM_KB))
	$(call sta_run,cgf_term_top,$(SYNTH_OUT)/term)

synth-regen:
	$(call orfs_run,cgf_regen_top,$(SYNTH_OUT)/regen,CGF_BLACKBOXES="$(SYNTH_TOP_BLACKBOXES)" synth,$(SYNTH_MEM_KB))
	$(call sta_run,cgf_regen_top,$(SYNTH_OUT)/regen)

# Stock flow to a routed block at both corners, then the summary of its reports
pnr-%-small:
	$(call orfs_run,cgf_$*,$(SYNTH_OUT)/pnr-$*-small,CGF_DEFINES="-D CGF_SMALL" finish,$(SYNTH_PNR_MEM_KB),,$(PNR_THREADS))
	$(PYTHON) scripts/pnr_report.py cgf_$* $(SYNTH_OUT)/pnr-$*-small

pnr-%:
	$(call orfs_run,cgf_$*,$(SYNTH_OUT)/pnr-$*,finish,$(SYNTH_PNR_MEM_KB),,$(PNR_THREADS))
	$(PYTHON) scripts/pnr_report.py cgf_$* $(SYNTH_OUT)/pnr-$*

# Every layout in the results, one at a time. A layout that fails does not stop the rest, but
# the target fails at the end with their names.
PNR_LAYOUTS := csr regen_link rs_kes rs_chien rvt-small itr-small bch_solver pm txf \
	rxa_mode rxa_fas rxa_unpack syn_cpar syn_irow enc_row

.PHONY: pnr
pnr:
	@failed=""; \
	for layout in $(PNR_LAYOUTS); do \
	  $(MAKE) --no-print-directory pnr-$$layout || failed="$$failed $$layout"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAIL,$$failed"; exit 1; fi

# The clock tree step alone on the saved placement of a reduced layout run, with the checks
# below 0 counted by path class. It reads 3_place.odb and writes only logs/.../cts_classes.log.
cts-classes-%-small:
	$(call orfs_run,cgf_$*,$(SYNTH_OUT)/pnr-$*-small,CGF_DEFINES="-D CGF_SMALL" \
		RUN_SCRIPT=$(CURDIR)/syn/cts_classes.tcl RUN_LOG_NAME_STEM=cts_classes run,$(SYNTH_PNR_MEM_KB),,$(PNR_THREADS))

# Gate-level checks in Icarus, each netlist beside its RTL from X (dv/syn/gls_compare.sv).
# cgf_csr takes the netlist of make synth-csr unless GLS_CSR_NETLIST names a routed one, and
# cgf_regen_link takes its routed netlist, with the macro models in place of the fake RAMs.
IVERILOG ?= iverilog
VVP ?= vvp
ASAP7_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_CELL_DIR)/*RVT*.v) $(wildcard $(ASAP7_CELL_DIR)/empty.v)
ASAP7_MACRO_MODELS := $(wildcard rtl/lib/asap7/models/*.v)
GLS_CSR_NETLIST ?= $(SYNTH_OUT)/csr/results/asap7/cgf_csr/base/1_2_yosys.v
GLS_REGEN_LINK_NETLIST ?= $(SYNTH_OUT)/pnr-regen_link/results/asap7/cgf_regen_link/base/6_final.v
GLS_REGEN_LINK_RTL := rtl/lib/cgf_ram_1r1w.v rtl/buf/cgf_buf_pace.v rtl/top/cgf_regen_link.v

# $(1) unit, $(2) netlist, $(3) RTL files, $(4) hint for a missing netlist
define gls_run
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at the ORFS flow folder))
	@test -n "$(filter %empty.v,$(ASAP7_CELL_MODELS))" -a -n "$(filter %SEQ_RVT_TT_220101.v,$(ASAP7_CELL_MODELS))" \
	  || { echo "gls-$(1): FAIL, cell models missing in $(ASAP7_CELL_DIR)"; exit 1; }
	@test -f $(2) || { echo "gls-$(1): FAIL, no netlist $(2) ($(4))"; exit 1; }
	@mkdir -p $(SYNTH_OUT)/gls-$(1)
	sed -E 's/^module cgf_$(1)( |\()/module cgf_$(1)_gate\1/' $(2) > $(SYNTH_OUT)/gls-$(1)/cgf_$(1)_gate.v
	@grep -q '^module cgf_$(1)_gate' $(SYNTH_OUT)/gls-$(1)/cgf_$(1)_gate.v \
	  || { echo "gls-$(1): FAIL, no cgf_$(1) module in the netlist"; exit 1; }
	$(IVERILOG) -g2012 -Irtl/include -s tb_gls_$(1) -o $(SYNTH_OUT)/gls-$(1)/tb_gls_$(1).vvp $(ASAP7_CELL_MODELS) \
	  $(ASAP7_MACRO_MODELS) $(SYNTH_OUT)/gls-$(1)/cgf_$(1)_gate.v $(3) dv/syn/gls_compare.sv dv/syn/tb_gls_$(1).sv \
	  > $(SYNTH_OUT)/gls-$(1)/build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(SYNTH_OUT)/gls-$(1)/build.log | tail -20; echo "gls-$(1): FAIL (build)"; exit 1; }
	$(VVP) -n $(SYNTH_OUT)/gls-$(1)/tb_gls_$(1).vvp > $(SYNTH_OUT)/gls-$(1)/test.log 2>&1 \
	  || { tail -20 $(SYNTH_OUT)/gls-$(1)/test.log; echo "gls-$(1): FAIL"; exit 1; }
	@grep -q '^PASS' $(SYNTH_OUT)/gls-$(1)/test.log || { tail -20 $(SYNTH_OUT)/gls-$(1)/test.log; echo "gls-$(1): FAIL (no PASS line)"; exit 1; }
	@grep -E '^(PASS|ERROR)' $(SYNTH_OUT)/gls-$(1)/test.log
endef

.PHONY: gls-csr gls-regen_link
gls-csr:
	$(call gls_run,csr,$(GLS_CSR_NETLIST),$(CSR_RTL),make synth-csr)

gls-regen_link:
	$(call gls_run,regen_link,$(GLS_REGEN_LINK_NETLIST),$(GLS_REGEN_LINK_RTL),make pnr-regen_link)

# Reset from X on the netlist of make synth-<run>, or on GLS_RESET_NETLIST. The inputs are held
# at 0, and every control output must be known on every cycle after the release. Icarus compiles
# a wide vector that is read bit by bit in far more than quadratic time, so Yosys first splits
# every net into bits, and it binds ports in about quadratic time, so scripts/gls_reset_ports.py
# leaves clk as the only port and the testbench reaches the other nets by hierarchical name. The
# script also lists the data outputs that are left out, with their reasons. cgf_enc and
# cgf_itr_flip have data outputs only and are not in the list, and the tops are run by name.
GLS_RESET_RUNS := txf bch rxa syn itr-own itr_state buf rvt rs pm csr regen_link
GLS_RESET_CYCLES ?= 200
gls_reset_top = $(if $(filter term regen,$(1)),cgf_$(1)_top,cgf_$(firstword $(subst -, ,$(1))))

.PHONY: gls-reset
gls-reset: $(addprefix gls-reset-,$(GLS_RESET_RUNS))

gls-reset-%: GLS_RESET_TOP = $(call gls_reset_top,$*)
gls-reset-%: GLS_RESET_DIR = $(SYNTH_OUT)/gls-reset-$*
gls-reset-%:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at the ORFS flow folder))
	$(eval GLS_RESET_FILE := $(or $(GLS_RESET_NETLIST),$(SYNTH_OUT)/$*/results/asap7/$(GLS_RESET_TOP)/base/1_2_yosys.v))
	@test -f $(GLS_RESET_FILE) || { echo "gls-reset-$*: FAIL, no netlist $(GLS_RESET_FILE) (make synth-$*)"; exit 1; }
	@mkdir -p $(GLS_RESET_DIR)
	$(YOSYS) -q -p "read_verilog $(GLS_RESET_FILE); splitnets -ports; write_verilog -noattr $(GLS_RESET_DIR)/netlist_bits.v" \
	  > $(GLS_RESET_DIR)/split.log 2>&1 || { tail -20 $(GLS_RESET_DIR)/split.log; echo "gls-reset-$*: FAIL (split)"; exit 1; }
	$(PYTHON) scripts/gls_reset_ports.py $* $(GLS_RESET_TOP) $(GLS_RESET_DIR)/netlist_bits.v $(GLS_RESET_DIR)/gls_reset_ports.vh \
	  $(GLS_RESET_DIR)/netlist_clk.v || { echo "gls-reset-$*: FAIL (ports)"; exit 1; }
	$(IVERILOG) -g2012 -I$(GLS_RESET_DIR) -s tb_gls_reset -Ptb_gls_reset.RUN_CYCLES=$(GLS_RESET_CYCLES) \
	  -o $(GLS_RESET_DIR)/tb_gls_reset.vvp $(ASAP7_CELL_MODELS) $(ASAP7_MACRO_MODELS) $(GLS_RESET_DIR)/netlist_clk.v \
	  dv/syn/tb_gls_reset.sv > $(GLS_RESET_DIR)/build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GLS_RESET_DIR)/build.log | tail -20; echo "gls-reset-$*: FAIL (build)"; exit 1; }
	$(VVP) -n $(GLS_RESET_DIR)/tb_gls_reset.vvp > $(GLS_RESET_DIR)/test.log 2>&1 \
	  || { tail -20 $(GLS_RESET_DIR)/test.log; echo "gls-reset-$*: FAIL"; exit 1; }
	@grep -q '^PASS' $(GLS_RESET_DIR)/test.log || { grep -E '^(ERROR|FAIL)' $(GLS_RESET_DIR)/test.log | head -20; echo "gls-reset-$*: FAIL"; exit 1; }
	@grep -E '^(PASS|note)' $(GLS_RESET_DIR)/test.log
