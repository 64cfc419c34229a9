rtl/lib/cgf_ram_1p.v
rtl/lib/cgf_ram_1r1w.v
rtl/buf/cgf_buf_pace.v
rtl/buf/cgf_buf_delay.v
rtl/buf/cgf_buf_flips.v
rtl/buf/cgf_buf_bank.v
rtl/buf/cgf_buf_bitmap.v
rtl/buf/cgf_buf_readout.v
rtl/buf/cgf_buf_rs.v
rtl/buf/cgf_buf_par.v
rtl/buf/cgf_buf.v
