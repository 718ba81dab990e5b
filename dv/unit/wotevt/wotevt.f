+incdir+rtl/include
+incdir+dv/checkers
+incdir+dv/unit/mem
-f dv/models/models.f
rtl/sur_ram_sp.v
rtl/sur_ram_1r1w.v
rtl/sur_ecc_enc.v
rtl/sur_ecc_dec.v
rtl/sur_fifo.v
rtl/sur_ecc_merge.v
rtl/sur_lap_join.v
rtl/sur_tbl_wbuf.v
rtl/sur_tbl_scrub.v
rtl/sur_tbl.v
rtl/sur_mul.v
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
dv/checkers/sur_tbl_chk.sv
dv/checkers/sur_fifo_chk.sv
dv/checkers/sur_ecc_merge_chk.sv
dv/checkers/sur_wot_chk.sv
dv/checkers/sur_wot_free_chk.sv
dv/unit/wotevt/tb_sur_wot_evt.sv
