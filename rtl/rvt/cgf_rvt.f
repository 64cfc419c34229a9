rtl/lib/cgf_ram_1r1w.v
rtl/rvt/cgf_rvt_lookup.v
rtl/rvt/cgf_rvt_bounds.v
rtl/rvt/cgf_rvt.v
