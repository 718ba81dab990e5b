// slang on the RTL builds
--std 1364-2005
-Wextra
-Werror

// Unused signals and parameters are left to Verilator, whose -Wall knows the
// unused_ naming and the include waiver in sur.vlt. slang's -Wunused would
// repeat them for every module that includes sur_defs.vh.

// A sur_tbl with SCRUB_ALONE leaves some of its ports open, and slang cannot
// waive a port by name. Verilator's PINMISSING checks every other instance.
-Wno-unconnected-input-port
-Wno-unconnected-output-port
