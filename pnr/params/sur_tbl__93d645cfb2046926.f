// tag table of sur_wsh at its layout size, one way
-GDEPTH=256
-GDATA_W=27
-GBUF_DEPTH=32
-GLATE_WRITES=14
-GSCRUB_REPORTS=0
