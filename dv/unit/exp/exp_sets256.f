+define+EXP_POS_SETS=256
-f dv/unit/exp/exp.f
