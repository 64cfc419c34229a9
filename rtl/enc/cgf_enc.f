+incdir+rtl/include
+incdir+rtl/enc
rtl/lib/cgf_ram_1r1w.v
rtl/enc/cgf_enc_row.v
rtl/enc/cgf_enc_col.v
rtl/enc/cgf_enc.v
