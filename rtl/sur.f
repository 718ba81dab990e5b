+incdir+rtl/include
rtl/sur_rst_sync.v
rtl/sur_crc32.v
rtl/sur_ecc_enc.v
rtl/sur_ecc_dec.v
rtl/sur_ram_sp.v
rtl/sur_ram_1r1w.v
rtl/sur_fifo.v
rtl/sur_ecc_q.v
rtl/sur_ecc_merge.v
rtl/sur_lap_join.v
rtl/sur_tbl_wbuf.v
rtl/sur_tbl_scrub.v
rtl/sur_tbl.v
rtl/sur_rec_ram.v
rtl/sur_mul.v
rtl/sur_ing_residue.v
rtl/sur_ing.v
rtl/sur_evt.v
rtl/sur_map.v
rtl/sur_arith.v
rtl/sur_hash.v
rtl/sur_wot_index.v
rtl/sur_wot_snoop.v
rtl/sur_wot_store.v
rtl/sur_wot_free.v
rtl/sur_wot_alloc.v
rtl/sur_wot_xid.v
rtl/sur_wot_evcheck.v
rtl/sur_wot_event.v
rtl/sur_wot_commit.v
rtl/sur_wot_launch.v
rtl/sur_wot_pipe.v
rtl/sur_wot_view.v
rtl/sur_wot_decide.v
rtl/sur_wot_ecc.v
rtl/sur_wot.v
rtl/sur_exp_acc.v
rtl/sur_exp_pos.v
rtl/sur_exp.v
rtl/sur_thr_merge.v
rtl/sur_thr_check.v
rtl/sur_thr.v
rtl/sur_wsh_tags.v
rtl/sur_wsh_loc.v
rtl/sur_wsh_view.v
rtl/sur_wsh_match.v
rtl/sur_wsh_decide.v
rtl/sur_wsh_pay.v
rtl/sur_wsh_ecc.v
rtl/sur_wsh.v
rtl/sur_vdt_cancel.v
rtl/sur_vdt.v
rtl/sur_csr_axil.v
rtl/sur_csr_count.v
rtl/sur_csr_ecc.v
rtl/sur_csr_cmd.v
rtl/sur_csr.v
rtl/sur_top.v
