[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 40
timeout 1500

[engines]
smtbmc yices

[script]
read_slang -D CGF_SMALL -Irtl/include -Irtl/itr --top fv_itr rtl/itr/cgf_itr.v dv/formal/itr/fv_itr_free.sv rtl/lib/cgf_ram_1r1w.v rtl/rvt/cgf_rvt_lookup.v rtl/rvt/cgf_rvt_bounds.v rtl/rvt/cgf_rvt.v dv/formal/itr/fv_itr.sv
prep -top fv_itr
flatten
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/include rtl/include
rtl/itr rtl/itr
rtl/lib rtl/lib
rtl/rvt rtl/rvt
dv/formal/itr/fv_itr.sv dv/formal/itr/fv_itr.sv
dv/formal/itr/fv_itr_free.sv dv/formal/itr/fv_itr_free.sv
