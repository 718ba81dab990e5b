rtl/sur_wsh_tags.v
rtl/sur_wsh_loc.v
rtl/sur_wsh_view.v
rtl/sur_wsh_match.v
rtl/sur_wsh_decide.v
rtl/sur_wsh_errq.v
rtl/sur_wsh.v
