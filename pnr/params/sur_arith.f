// sur_arith at layout size
-GSYMBOLS=1024
