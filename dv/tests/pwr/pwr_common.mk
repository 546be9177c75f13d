# Files and options of the power tests: the one bench of tb_vg_top (top_common.mk), whose test
# package includes this folder's tests (vg_pwr_tests.svh, vg_pwr_rev_tests.svh) and which binds
# the power tests' probes in every build. Recursive assignments: the fragments of dv/tests/top,
# which define VG_TOP_TB_FILES, are read after this folder. The other variables of this folder
# (PWR_MIX_, PWR_REV_, PWR_WAKE_) name the same bench.
PWR_TB_FILES = $(VG_TOP_TB_FILES)
PWR_TB_ARGS  = $(VG_TOP_TB_ARGS)
