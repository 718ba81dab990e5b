# sur_ecc_q unit tests

TESTS += eccq_random
eccq_random_FILES := dv/unit/eccq/eccq.f
eccq_random_TOP := tb_sur_ecc_q
eccq_random_C :=
eccq_random_SEEDS := 1 2 3
