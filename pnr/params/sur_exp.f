// sur_exp at layout size
-GACCOUNTS=128
-GSYMBOLS=1024
-GPOS_SETS=1024
