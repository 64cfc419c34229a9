../scr/cgf_scr_key.v
cgf_rxa_scr.v
cgf_rxa_fas.v
cgf_rxa_unpack.v
cgf_rxa_mode.v
cgf_rxa.v
