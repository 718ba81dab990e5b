+define+EXP_SYMBOLS=48
-f dv/unit/exp/exp.f
