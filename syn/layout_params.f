// Reduced table sizes for layout and for the reduced-size lint build
-GACCOUNTS=1024
-GGROUPS=256
-GLIMITS=256
-GSYMBOLS=1024
-GORDERS=2048
-GINDEX_SETS=512
-GPOS_SETS=1024
-GWASH_SETS=256
