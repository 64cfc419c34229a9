+incdir+rtl/include
+incdir+rtl/rs
rtl/rs/cgf_rs_win.v
rtl/rs/cgf_rs_step.v
rtl/rs/cgf_rs_enc.v
rtl/rs/cgf_rs_syn.v
rtl/rs/cgf_rs_kes.v
rtl/rs/cgf_rs_chien.v
rtl/rs/cgf_rs_dec.v
rtl/rs/cgf_rs.v
