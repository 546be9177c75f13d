# Files and options of the power tests: the top-level testbench files with the power test
# package in place of the top-level one. Recursive assignments: the fragments of dv/tests/top,
# which define VG_TOP_TB_FILES, are read after this folder.
PWR_TB_FILES = $(subst dv/tests/top/vg_top_tests_pkg.sv,dv/tests/pwr/vg_pwr_tests_pkg.sv,$(VG_TOP_TB_FILES))
PWR_TB_ARGS  = $(VG_TOP_TB_ARGS) -Idv/tests/pwr
