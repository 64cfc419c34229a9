+incdir+rtl/include
+incdir+rtl/enc
+incdir+rtl/syn
+incdir+rtl/itr
+incdir+rtl/rs
rtl/lib/cgf_ram_1p.v
rtl/lib/cgf_ram_1r1w.v
rtl/lib/cgf_rst_sync.v
rtl/lib/cgf_sync.v
rtl/enc/cgf_enc_row.v
rtl/enc/cgf_enc_col.v
rtl/enc/cgf_enc.v
rtl/scr/cgf_scr_key.v
rtl/txf/cgf_txf_inj.v
rtl/txf/cgf_txf_mode.v
rtl/txf/cgf_txf.v
rtl/rxa/cgf_rxa_scr.v
rtl/rxa/cgf_rxa_fas.v
rtl/rxa/cgf_rxa_unpack.v
rtl/rxa/cgf_rxa_mode.v
rtl/rxa/cgf_rxa.v
rtl/syn/cgf_syn_col.v
rtl/syn/cgf_syn_irow.v
rtl/syn/cgf_syn_rows.v
rtl/syn/cgf_syn_par.v
rtl/syn/cgf_syn_cpar.v
rtl/syn/cgf_syn.v
rtl/bch/cgf_bch_solver.v
rtl/bch/cgf_bch.v
rtl/itr/cgf_itr_state.v
rtl/itr/cgf_itr_flip.v
rtl/itr/cgf_itr.v
rtl/rvt/cgf_rvt_lookup.v
rtl/rvt/cgf_rvt_bounds.v
rtl/rvt/cgf_rvt.v
rtl/buf/cgf_buf_pace.v
rtl/buf/cgf_buf_delay.v
rtl/buf/cgf_buf_flips.v
rtl/buf/cgf_buf_bank.v
rtl/buf/cgf_buf_bitmap.v
rtl/buf/cgf_buf_readout.v
rtl/buf/cgf_buf_rs.v
rtl/buf/cgf_buf_par.v
rtl/buf/cgf_buf.v
rtl/rs/cgf_rs_win.v
rtl/rs/cgf_rs_step.v
rtl/rs/cgf_rs_enc.v
rtl/rs/cgf_rs_syn.v
rtl/rs/cgf_rs_kes.v
rtl/rs/cgf_rs_chien.v
rtl/rs/cgf_rs_dec.v
rtl/rs/cgf_rs.v
rtl/pm/cgf_pm_popcnt.v
rtl/pm/cgf_pm_rs.v
rtl/pm/cgf_pm.v
rtl/csr/cgf_csr_rst.v
rtl/csr/cgf_csr.v
rtl/csr/cgf_csr_loop.v
rtl/top/cgf_core.v
