rtl/bch/cgf_bch_solver.v
rtl/bch/cgf_bch.v
