+define+TBL_SCRUB_ALONE=1
-f dv/unit/tbl/tbl.f
