TESTS += csr_directed
csr_directed_FILES := dv/unit/csr/csr.f
csr_directed_TOP := tb_sur_csr
csr_directed_C :=
csr_directed_ARGS := +scenario=directed
csr_directed_SEEDS := 1 2

TESTS += csr_random
csr_random_FILES := dv/unit/csr/csr.f
csr_random_TOP := tb_sur_csr
csr_random_C :=
csr_random_ARGS := +scenario=random +operations=4000
csr_random_SEEDS := 1 2

# random start state of every register of the register file
TESTS += csr_random_start
csr_random_start_FILES := dv/unit/csr/csr.f
csr_random_start_TOP := tb_sur_csr
csr_random_start_C :=
csr_random_start_ARGS := +scenario=random +operations=500 +reset_at_start
csr_random_start_SEEDS := 1 2 3 4 5 6 7 8
csr_random_start_RANDOM_START := sur_csr
