+incdir+rtl/include
rtl/sur_ecc_q.v
rtl/sur_thr.v
