-f rtl/cgf_core.f
rtl/top/cgf_term_top.v
