// sur_wot at layout size
-GORDERS=1024
-GINDEX_SETS=256
