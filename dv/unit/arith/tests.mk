TESTS += arith_mul
arith_mul_FILES := dv/unit/arith/mul.f
arith_mul_TOP := tb_sur_mul
arith_mul_C :=
arith_mul_ARGS :=
arith_mul_SEEDS := 1

TESTS += arith_corners
arith_corners_FILES := dv/unit/arith/arith.f
arith_corners_TOP := tb_sur_arith
arith_corners_C :=
arith_corners_ARGS := +scenario=corners
arith_corners_SEEDS := 1

TESTS += arith_random
arith_random_FILES := dv/unit/arith/arith.f
arith_random_TOP := tb_sur_arith
arith_random_C :=
arith_random_ARGS := +scenario=random +operations=40000
arith_random_SEEDS := 1 2

TESTS += arith_random_start
arith_random_start_FILES := dv/unit/arith/arith.f
arith_random_start_TOP := tb_sur_arith
arith_random_start_C :=
arith_random_start_ARGS := +scenario=random +operations=5000
arith_random_start_SEEDS := 1
arith_random_start_RANDOM_START := sur_arith

TESTS += arith_scrub
arith_scrub_FILES := dv/unit/arith/arith.f
arith_scrub_TOP := tb_sur_arith
arith_scrub_C :=
arith_scrub_ARGS := +scenario=scrub +operations=5000
arith_scrub_SEEDS := 1 2

TESTS += arith_parts
arith_parts_FILES := dv/unit/arith/arith.f
arith_parts_TOP := tb_sur_arith
arith_parts_C :=
arith_parts_ARGS := +scenario=parts
arith_parts_SEEDS := 1 2
