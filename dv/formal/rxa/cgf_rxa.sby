[tasks]
frame
mode

[options]
mode prove
frame: depth 4
mode: depth 4
timeout 600

[engines]
smtbmc yices

[script]
frame: read_slang -I. cgf_scr_key.v cgf_rxa_scr.v cgf_rxa_fas.v cgf_rxa_unpack.v cgf_rxa_mode.v cgf_rxa.v cgf_rxa_frame_chk.sv cgf_rxa_fv.sv --top cgf_rxa_fv
frame: hierarchy -top cgf_rxa_fv
frame: proc
frame: select -assert-count 2 cgf_rxa_fv/w:u_rxa.u_fas.hunt_hit cgf_rxa_fv/w:u_rxa.u_fas.fas_wrong
frame: cutpoint cgf_rxa_fv/w:u_rxa.u_fas.hunt_hit cgf_rxa_fv/w:u_rxa.u_fas.fas_wrong
mode: read_slang -I. cgf_rxa_mode.v cgf_rxa_mode_fv.sv --top cgf_rxa_mode_fv
frame: prep -top cgf_rxa_fv
frame: select -assert-count 9 cgf_rxa_fv/t:$check cgf_rxa_fv/r:FLAVOR=assert %i
mode: prep -top cgf_rxa_mode_fv

[files]
rtl/include/cgf_frame.vh
rtl/scr/cgf_scr_key.v
rtl/rxa/cgf_rxa_scr.v
rtl/rxa/cgf_rxa_fas.v
rtl/rxa/cgf_rxa_unpack.v
rtl/rxa/cgf_rxa_mode.v
rtl/rxa/cgf_rxa.v
dv/checkers/cgf_rxa_frame_chk.sv
dv/formal/rxa/cgf_rxa_fv.sv
dv/formal/rxa/cgf_rxa_mode_fv.sv
