# ORFS design config shared by every unit and the full terminal build.
# CGF_ROOT (repository root), CGF_TOP, CGF_FILES and the optional CGF_DEFINES and
# CGF_BLACKBOXES come from dv/syn/syn.mk.
export PLATFORM = asap7
export DESIGN_NAME = $(CGF_TOP)
export DESIGN_NICKNAME = $(CGF_TOP)

export VERILOG_FILES = $(CGF_FILES)
export VERILOG_INCLUDE_DIRS = $(CGF_INCDIRS)
export VERILOG_DEFINES = $(CGF_DEFINES)
export SYNTH_BLACKBOXES = $(CGF_BLACKBOXES)
export SYNTH_CANONICALIZE_TCL = $(CGF_ROOT)/syn/cut_units.tcl
export SDC_FILE = $(CGF_ROOT)/syn/cgf.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_MEMORY_MAX_BITS = 32768

# Macros
CGF_RAMS = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeram7_128x64 \
	fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
	fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach ram,$(CGF_RAMS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(CGF_RAMS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Per-corner figures for scripts/pnr_report.py
export POST_FINAL_REPORT_TCL = $(CGF_ROOT)/syn/pnr_corners.tcl

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
