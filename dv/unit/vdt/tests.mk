TESTS += vdt_frame
vdt_frame_FILES := dv/unit/vdt/vdt_frame.f
vdt_frame_TOP := tb_sur_frame
vdt_frame_C := dv/c/sur_dpi.c
vdt_frame_ARGS := +packets=20000
vdt_frame_SEEDS := 1 2

TESTS += vdt_cancel
vdt_cancel_FILES := dv/unit/vdt/vdt_frame.f
vdt_cancel_TOP := tb_sur_frame
vdt_cancel_C := dv/c/sur_dpi.c
vdt_cancel_ARGS := +packets=20000 +cancel_mix=25
vdt_cancel_SEEDS := 3 4
