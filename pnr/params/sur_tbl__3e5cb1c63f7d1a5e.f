// payload table of sur_wsh at its layout size, one half of a word
-GDEPTH=2048
-GDATA_W=1648
-GBUF_DEPTH=32
-GLATE_WRITES=14
-GSCRUB_REPORTS=0
