+define+TBL_DEPTH=16384
-f dv/unit/tbl/tbl.f
