+define+EXP_ACCOUNTS=16384
+define+EXP_POS_SETS=16384
-f dv/unit/exp/exp.f
