`verilator_config

// The shared localparam files are included in every module body, and most
// modules use only a few of their constants. The -match form is needed
// because Verilator 5.052 drops a plain -file waiver for included text in
// instances below the top.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// sur_map locks the account itself on its own double-bit errors; the flag is
// an output for its bound checker and unit test, and no other unit needs it
lint_off -rule UNUSEDSIGNAL -file "*rtl/sur_top.v" -match "*'map_dbe_p10'*"

// A sur_tbl with SCRUB_ALONE leaves the ports of a joined walk and of the
// second walk open
lint_off -rule PINMISSING -file "*rtl/sur_*.v" -match "*missing pin: 'scrub_join'"
lint_off -rule PINMISSING -file "*rtl/sur_*.v" -match "*missing pin: 'scrub_part_*'"
lint_off -rule PINMISSING -file "*rtl/sur_*.v" -match "*missing pin: 'scrub_word_*'"
lint_off -rule PINMISSING -file "*rtl/sur_*.v" -match "*missing pin: 'walk_en'"
lint_off -rule PINMISSING -file "*rtl/sur_*.v" -match "*missing pin: 'walk_data'"
lint_off -rule PINMISSING -file "*rtl/sur_*.v" -match "*missing pin: 'rewrite'"
lint_off -rule PINMISSING -file "*rtl/sur_*.v" -match "*missing pin: 'rewrite_data'"
