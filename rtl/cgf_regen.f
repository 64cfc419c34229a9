-f rtl/cgf_core.f
rtl/top/cgf_regen_link.v
rtl/top/cgf_regen_top.v
