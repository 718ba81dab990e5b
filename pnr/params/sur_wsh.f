// sur_wsh at layout size
-GSYMBOLS=1024
-GORDERS=2048
-GWASH_SETS=256
