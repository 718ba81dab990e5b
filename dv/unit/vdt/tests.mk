TESTS += vdt_frame
vdt_frame_FILES := dv/unit/vdt/vdt_frame.f
vdt_frame_TOP := tb_sur_frame
vdt_frame_C := dv/c/sur_dpi.c
vdt_frame_ARGS := +packets=20000
vdt_frame_SEEDS := 1 2
