// sur_wot at layout size
-GORDERS=2048
-GINDEX_SETS=512
