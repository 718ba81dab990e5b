// sur_exp at layout size
-GACCOUNTS=1024
-GSYMBOLS=1024
-GPOS_SETS=1024
