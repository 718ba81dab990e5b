`verilator_config

// The shared localparam files are included in every module body, and most
// modules use only a few of their constants. The -match form is needed
// because Verilator 5.052 drops a plain -file waiver for included text in
// instances below the top.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// The throttle unit is built apart and not wired in yet. These are its inputs:
// the throttle registers, the account kill flag and the final reason.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sur_top.v" -match "*'map_account_kill_p3'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sur_top.v" -match "*'vdt_reason_p11'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sur_top.v" -match "*'csr_repeat_ns'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sur_top.v" -match "*'csr_thr_interval'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sur_top.v" -match "*'csr_thr_interval_we'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sur_top.v" -match "*'csr_thr_sess'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sur_top.v" -match "*'csr_thr_acct'*"

// sur_map locks the account itself on its own double-bit errors; the flag is
// an output for its bound checker and unit test, and no other unit needs it
lint_off -rule UNUSEDSIGNAL -file "*rtl/sur_top.v" -match "*'map_dbe_p10'*"
