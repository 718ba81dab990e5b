`verilator_config

// The shared localparam files are included in every module body, and most
// modules use only a few of their constants. The -match form is needed
// because Verilator 5.052 drops a plain -file waiver for included text in
// instances below the top.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"
