// location table of sur_wsh at its layout size
-GDEPTH=2048
-GDATA_W=16
-GBUF_DEPTH=32
-GLATE_WRITES=14
-GSCRUB_ALONE=1
