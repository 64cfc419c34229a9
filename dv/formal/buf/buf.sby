[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 80
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D CGF_SMALL -Irtl/include --top fv_buf rtl/lib/cgf_ram_1p.v dv/formal/buf/fv_ram_1r1w.sv rtl/buf/cgf_buf_pace.v rtl/buf/cgf_buf_bank.v rtl/buf/cgf_buf_bitmap.v dv/formal/buf/fv_buf.sv
prep -top fv_buf
flatten
setundef -undriven -anyseq
techmap
opt -fast
setundef -anyseq

[files]
rtl/include rtl/include
rtl/lib rtl/lib
rtl/buf rtl/buf
dv/formal/buf/fv_ram_1r1w.sv dv/formal/buf/fv_ram_1r1w.sv
dv/formal/buf/fv_buf.sv dv/formal/buf/fv_buf.sv
