+incdir+rtl/include
rtl/txf/cgf_txf_inj.v
rtl/txf/cgf_txf.v
