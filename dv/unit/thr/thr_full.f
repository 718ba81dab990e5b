+define+THR_ACCOUNTS=16384
-f dv/unit/thr/thr.f
