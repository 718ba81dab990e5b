+incdir+rtl/include
rtl/sur_ecc_q.v
rtl/sur_thr_merge.v
rtl/sur_thr_check.v
rtl/sur_thr.v
