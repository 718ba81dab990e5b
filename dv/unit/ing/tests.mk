TESTS += ing_sanitizer
ing_sanitizer_FILES := dv/unit/ing/ing_sanitizer.f
ing_sanitizer_TOP := tb_sur_ing
ing_sanitizer_C := dv/c/sur_dpi.c
ing_sanitizer_ARGS := +packets=20000
ing_sanitizer_SEEDS := 1
