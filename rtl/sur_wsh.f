rtl/sur_wsh_tags.v
rtl/sur_wsh_loc.v
rtl/sur_wsh_view.v
rtl/sur_wsh_match.v
rtl/sur_wsh_decide.v
rtl/sur_wsh_pay.v
rtl/sur_wsh_ecc.v
rtl/sur_wsh.v
