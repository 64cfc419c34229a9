+incdir+rtl/include
rtl/scr/cgf_scr_key.v
rtl/txf/cgf_txf_inj.v
rtl/txf/cgf_txf_mode.v
rtl/txf/cgf_txf.v
