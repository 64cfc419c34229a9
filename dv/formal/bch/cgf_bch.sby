[tasks]
control
explain
locate

[options]
control: mode prove
explain: mode bmc
locate: mode bmc
depth 10
explain: skip 9
locate: skip 9
timeout 900

[engines]
control: abc pdr
explain: smtbmc yices
locate: smtbmc yices

[script]
control: read_slang -D CGF_SMALL -D FV_CONTROL -I. cgf_bch_solver.v cgf_bch_fv.sv --top cgf_bch_fv
explain: read_slang -D CGF_SMALL -D FV_FREE -I. cgf_bch_solver.v cgf_bch_fv.sv --top cgf_bch_fv
locate: read_slang -D CGF_SMALL -D FV_LOCATE -I. cgf_bch_solver.v cgf_bch_fv.sv --top cgf_bch_fv
prep -top cgf_bch_fv

[files]
rtl/bch/cgf_bch_solver.v
rtl/include/cgf_gf.vh
rtl/include/cgf_gf5_tables.vh
dv/formal/bch/cgf_bch_fv.sv
