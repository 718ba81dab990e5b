// sur_thr at layout size
-GACCOUNTS=1024
