+incdir+rtl/include
rtl/sur_thr.v
