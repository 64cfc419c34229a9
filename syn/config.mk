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

# Hold repair runs at CTS on placement estimates and after global routing on its estimates, but
# the final report times the OpenRCX extraction of the real routes. That shift left about -5 ps
# on the pace-ring macro write data in cgf_regen_link, so every unit is repaired to a 20 ps
# hold margin instead of 0. The reported slack is still taken against 0.
export HOLD_SLACK_MARGIN = 20

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# At 40% and 0.6 the router left 2,486 violations in the solver lane after two passes, so the
# lane gets a larger core and its cells are spread evenly over it.
ifeq ($(CGF_TOP),cgf_bch_solver)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.40
endif

# The reduced cgf_buf packs its 83 macros into arrays whose gaps are only the 2 um halos. With
# the stock clustering TritonCTS drove up to four macro clock pins 333 um apart from one leaf
# buffer, and detailed placement moved the leaf and long-wire buffers that it had put in the
# halos by up to 273 um. One delay macro then had its clock 3.7 ns after the edge at the slow
# corner, against about 1.4 ns at the flops. Pairs of macros within 60 um keep the macro
# leaves short. A clustering size of 1 crashed TritonCTS on this block. The delay ring alone
# (42 macros) showed the same skew with the stock clustering, -3.8 ns of hold into a macro
# write enable, and ran out of hold buffers. With this clustering it still ran out of them, at
# -0.93 ns into a macro's write data (doc/implementation.rst, "Reduced buffer").
ifneq ($(filter $(CGF_TOP),cgf_buf cgf_buf_delay),)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 \
	-macro_clustering_max_diameter 60
endif
