// slang on the testbenches, with its default warnings
-Werror

// the open ports of a sur_tbl with SCRUB_ALONE, as in slang.f
-Wno-unconnected-input-port
-Wno-unconnected-output-port
