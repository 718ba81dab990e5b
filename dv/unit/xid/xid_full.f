+define+XID_SETS=2048
-f dv/unit/xid/xid.f
