+incdir+rtl/include
+incdir+rtl/syn
rtl/syn/cgf_syn_col.v
rtl/syn/cgf_syn_irow.v
rtl/syn/cgf_syn_rows.v
rtl/syn/cgf_syn_par.v
rtl/syn/cgf_syn_cpar.v
rtl/syn/cgf_syn.v
