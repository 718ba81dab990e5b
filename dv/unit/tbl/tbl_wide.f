+define+TBL_DATA_W=256
-f dv/unit/tbl/tbl.f
