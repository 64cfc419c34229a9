rtl/pm/cgf_pm_popcnt.v
rtl/pm/cgf_pm_rs.v
rtl/pm/cgf_pm.v
