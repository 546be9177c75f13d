# Files and options of the mixed power test (vg_pwr_test_mix.svh): the power test bench with the
# flow-control test base and its link partner files on the include path; VG_PWR_MIX brings the
# test into the power test package. Recursive assignments, as in pwr_common.mk.
PWR_MIX_TB_FILES = $(PWR_TB_FILES)
PWR_MIX_TB_ARGS  = $(PWR_TB_ARGS) -Idv/tests/fc -Idv/tests/rxpath +define+VG_PWR_MIX
