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

TESTS += vdt_notice_meet
vdt_notice_meet_FILES := dv/unit/vdt/vdt_notice.f
vdt_notice_meet_TOP := tb_sur_vdt_notice
vdt_notice_meet_ARGS := +case=meet
vdt_notice_meet_SEEDS := 1 2

TESTS += vdt_notice_fill
vdt_notice_fill_FILES := dv/unit/vdt/vdt_notice.f
vdt_notice_fill_TOP := tb_sur_vdt_notice
vdt_notice_fill_ARGS := +case=fill
vdt_notice_fill_SEEDS := 1
